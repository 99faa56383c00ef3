#include <unistd.h>

#include <climits>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Names the file after the bench folder, the test and the seed, so that runs
// side by side never share a file.
extern "C" void mxl_cov_write() {
  char path[PATH_MAX] = {};
  std::string bench = "bench";
  if (readlink("/proc/self/exe", path, sizeof(path) - 1) > 0) {
    std::string exe(path);
    std::string folder = exe.substr(0, exe.rfind('/'));
    bench = folder.substr(folder.rfind('/') + 1);
  }

  std::string test = "run";
  std::string seed = "1";
  const std::string test_arg = Verilated::commandArgsPlusMatch("test=");
  if (!test_arg.empty()) test = test_arg.substr(6);
  const std::string seed_arg = Verilated::commandArgsPlusMatch("verilator+seed+");
  if (!seed_arg.empty()) seed = seed_arg.substr(16);

  const char* folder = std::getenv("MXL_COVERAGE_DIR");
  std::string name = std::string(folder ? folder : ".") + "/" + bench + "." + test + "." + seed + ".dat";
  Verilated::threadContextp()->coveragep()->write(name);
}
