#include <sys/stat.h>
#include <unistd.h>

#include <climits>
#include <cstdlib>
#include <string>

#include "svdpi.h"
#include "verilated.h"
#include "verilated_cov.h"

// Names the file after the bench, the test and the seed, so that runs side by
// side never share a file. The bench is the binary's folder under the build
// folder that holds the data folder, less its coverage and unit parts (top,
// slice, ctrl_full).
extern "C" void mxl_cov_write() {
  // A bench run by hand, outside make, leaves no data file
  const char* env = std::getenv("MXL_COVERAGE_DIR");
  if (!env) return;
  const std::string folder = env;
  mkdir(folder.c_str(), 0777);

  std::string bench = "bench";
  char path[PATH_MAX] = {};
  if (readlink("/proc/self/exe", path, sizeof(path) - 1) > 0) {
    const std::string exe(path);
    std::string dir = exe.substr(0, exe.rfind('/'));
    char real[PATH_MAX] = {};
    const std::string data = realpath(folder.c_str(), real) ? real : folder;
    const std::string root = data.substr(0, data.rfind('/') + 1);
    if (!root.empty() && dir.compare(0, root.size(), root) == 0) {
      dir = dir.substr(root.size());
    } else {
      dir = dir.substr(dir.rfind('/') + 1);
    }
    if (dir.compare(0, 9, "coverage/") == 0) dir = dir.substr(9);
    if (dir.compare(0, 5, "unit/") == 0) dir = dir.substr(5);
    for (char& letter : dir) {
      if (letter == '/') letter = '_';
    }
    bench = dir;
  }

  std::string test = "run";
  std::string seed = "1";
  const std::string test_arg = Verilated::commandArgsPlusMatch("test=");
  if (!test_arg.empty()) test = test_arg.substr(6);
  const std::string seed_arg = Verilated::commandArgsPlusMatch("verilator+seed+");
  if (!seed_arg.empty()) seed = seed_arg.substr(16);

  Verilated::threadContextp()->coveragep()->write(folder + "/" + bench + "." + test + "." + seed + ".dat");
}
