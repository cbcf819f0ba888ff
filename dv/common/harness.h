#pragma once

#include <verilated.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>

#include "../model/results.h"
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

// steps a bench for a number of clocks, and fails it past the watchdog clock
template <typename Unit, typename... Arguments>
bool run_clocks(Unit& unit, uint64_t clocks, uint64_t watchdog, const Arguments&... arguments) {
  for (uint64_t clock = 0; clock < clocks; clock++) {
    if (!unit.step(arguments...)) return false;
    if (unit.bench().cycle() > watchdog) {
      unit.fail("watchdog");
      return false;
    }
  }
  return true;
}

// pass and fail lines of the tests of one bench, with no list of known failures
class Tally : public ctc::Verdict {
 public:
  // each scenario on a fresh bench, with seeds counted up from the first
  template <typename Scenario, size_t Count, typename Run>
  uint32_t run_each(const Scenario (&scenarios)[Count], uint32_t seed, Run run) {
    for (const Scenario& scenario : scenarios) {
      Bench bench(seed++);
      std::string error;
      bool ok = run(bench, scenario, error);
      record(scenario.name, ok, error);
    }
    return seed;
  }
};

template <typename Scenario, size_t Count, typename Run>
int run_scenarios(int argc, char** argv, const Scenario (&scenarios)[Count], uint32_t seed, Run run) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  tally.run_each(scenarios, seed, run);
  return tally.finish();
}
