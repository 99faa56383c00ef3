#pragma once

#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "verilated.h"

// Coverage builds write their data file before the model is deleted
#if VM_COVERAGE
extern "C" void mxl_cov_write();
#endif

namespace tb {

class Harness {
 public:
  Harness(int argc, char** argv, const char* name, uint64_t max_cycles)
      : context_(new VerilatedContext), name_(name), max_cycles_(max_cycles) {
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    rng_.seed(static_cast<uint64_t>(context_->randSeed()) * 0x9e3779b97f4a7c15ULL + 1);
  }

  VerilatedContext* context() { return context_.get(); }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  bool chance(double probability) {
    return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
  }
  uint64_t below(uint64_t limit) { return std::uniform_int_distribution<uint64_t>(0, limit - 1)(rng_); }

  // Counts a cycle and stops the run when the watchdog expires.
  bool tick() {
    ++cycle_;
    if (cycle_ > max_cycles_) {
      error("watchdog expired after " + std::to_string(max_cycles_) + " cycles");
      return false;
    }
    return !context_->gotFinish() && !context_->gotError() && errors_ < kMaxErrors;
  }

  void error(const std::string& message) {
    ++errors_;
    if (errors_ <= kMaxErrors) {
      std::fprintf(stderr, "%s: ERROR at cycle %llu: %s\n", name_, static_cast<unsigned long long>(cycle_),
                   message.c_str());
    }
  }

  bool check(bool condition, const std::string& message) {
    if (!condition) {
      error(message);
    }
    return condition;
  }

  int errors() const { return errors_; }
  const char* name() const { return name_; }

  // Assertion failures inside the model count as errors too.
  int finish() {
#if VM_COVERAGE
    mxl_cov_write();
#endif
    if (context_->gotError()) {
      error("assertion or $error reported by the model");
    }
    if (errors_ == 0) {
      std::printf("%s: PASS (%llu cycles, seed %d)\n", name_, static_cast<unsigned long long>(cycle_),
                  context_->randSeed());
      return 0;
    }
    std::printf("%s: FAIL (%d errors, seed %d)\n", name_, errors_, context_->randSeed());
    return 1;
  }

 private:
  static constexpr int kMaxErrors = 20;
  std::unique_ptr<VerilatedContext> context_;
  const char* name_;
  uint64_t max_cycles_;
  uint64_t cycle_ = 0;
  int errors_ = 0;
  std::mt19937_64 rng_;
};

}  // namespace tb
