#include <cstring>
#include <stdexcept>

#include "Vmxl_tb.h"
#include "tb_env.h"
#include "tb_tests.h"
#include "verilated.h"

int main(int argc, char **argv) {
  std::string name;
  uint64_t seed = 1;
  bool require_arrays = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
    if (!std::strncmp(argv[i], "+verilator+seed+", 16)) seed = std::strtoull(argv[i] + 16, nullptr, 0);
    if (!std::strcmp(argv[i], "+require_invariants")) require_arrays = true;
    if (!std::strcmp(argv[i], "+trace")) Log::verbose = 1;
    if (!std::strcmp(argv[i], "+list")) {
      for (auto &[test, body] : top_tests()) std::printf("%s\n", test.c_str());
      return 0;
    }
  }
  auto it = top_tests().find(name);
  if (it == top_tests().end()) {
    std::printf("FAIL: no test named '%s'\n", name.c_str());
    return 2;
  }

  Env env(argc, argv, seed);
#ifdef MXL_TB_DOUBLE
  env.double_build = true;
  env.check_memory_side = false;
  env.mem->cfg.check_write_through = false;
#endif
  env.deadline = env.top_plusarg("cycles", env.deadline);
  env.mem->cfg.latency = int(env.top_plusarg("mem_latency", 160));

  try {
    env.reset(8);
    env.wait_init();
    uint64_t prefetch = env.top_plusarg("pf_ctrl", ~0ULL);
    if (prefetch != ~0ULL) env.apb_write(0x028, uint32_t(prefetch));
    it->second(env);
    env.drain();
    env.end_of_test(require_arrays || env.require_invariants || name == "invariants");
  } catch (const std::exception &error) {
    Log::error("%s", error.what());
  }

  std::printf("%s %s seed %llu after %llu cycles, %llu errors\n", Log::errors ? "FAIL" : "PASS", name.c_str(),
              (unsigned long long)seed, (unsigned long long)env.now(), (unsigned long long)Log::errors);
  return Log::errors ? 1 : 0;
}
