#pragma once

#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "Vdut.h"
#include "wide_port.h"

// seed from --seed N on the command line, or the bench's own default
inline uint32_t seed_argument(int argc, char** argv, uint32_t fallback) {
  uint32_t seed = fallback;
  for (int i = 1; i + 1 < argc; i++) {
    if (std::string(argv[i]) == "--seed") seed = static_cast<uint32_t>(std::strtoul(argv[i + 1], nullptr, 0));
  }
  std::printf("seed %u\n", seed);
  return seed;
}

class Bench {
 public:
  explicit Bench(uint32_t seed) : random_(seed) {
    context_.reset(new VerilatedContext);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    context_->errorLimit(1000000);
    dut_.reset(new Vdut{context_.get()});
    dut_->clk = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  Vdut* dut() { return dut_.get(); }
  uint64_t cycle() const { return cycle_; }

  // inputs are applied with clk low, so combinational outputs settle before the edge
  void settle() { dut_->eval(); }

  bool tick() {
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
    // assertion failures only count while under the error limit, so compare counts
    int errors = context_->errorCount();
    bool clean = errors == errors_seen_;
    errors_seen_ = errors;
    return clean;
  }

  bool chance(double probability) { return uniform_(random_) < probability; }
  uint32_t below(uint32_t limit) { return limit ? random_() % limit : 0; }
  uint32_t word() { return random_(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdut> dut_;
  std::mt19937 random_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  uint64_t cycle_ = 0;
  int errors_seen_ = 0;
};

class Tally {
 public:
  void record(const std::string& name, bool ok, const std::string& detail) {
    if (ok) {
      passed_++;
      std::printf("PASS %s\n", name.c_str());
    } else {
      failed_++;
      std::printf("FAIL %s: %s\n", name.c_str(), detail.c_str());
    }
  }

  int finish() const {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return (failed_ == 0 && passed_ > 0) ? 0 : 1;
  }

 private:
  int passed_ = 0;
  int failed_ = 0;
};
