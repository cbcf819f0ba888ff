#include <deque>
#include <string>

#include "harness.h"

#ifdef FIFO_DEPTH
static const unsigned kCapacity = FIFO_DEPTH;
#else
static const unsigned kCapacity = 2;
#endif
static const uint64_t kDataMask = (DATA_WIDTH >= 64) ? ~0ull : ((1ull << DATA_WIDTH) - 1);
static const uint64_t kStallLimit = 1000;

struct Scenario {
  const char* name;
  double valid_rate;
  double ready_rate;
  double reset_rate;
  int items;
};

static std::string describe(uint64_t cycle, const std::string& what) {
  return "cycle " + std::to_string(cycle) + ": " + what;
}

static bool run(Bench& bench, const Scenario& scenario, std::string& error) {
  Vdut* dut = bench.dut();
  std::deque<uint64_t> expected;
  bool offering = false;
  uint64_t offer = 0;
  int delivered = 0;
  int reset_left = 0;
  bool first_after_reset = true;
  uint64_t stall = 0;

  // reset from random state
  dut->rst_n = 0;
  dut->s_valid = 0;
  dut->m_ready = 0;
  for (int i = 0; i < 3; i++) bench.tick();

  while (delivered < scenario.items) {
    if (reset_left == 0 && bench.chance(scenario.reset_rate)) reset_left = 1 + bench.below(3);
    bool in_reset = reset_left > 0;

    if (!offering && bench.chance(scenario.valid_rate)) {
      offering = true;
      offer = ((static_cast<uint64_t>(bench.word()) << 32) | bench.word()) & kDataMask;
    }
    dut->rst_n = in_reset ? 0 : 1;
    dut->s_valid = offering;
    dut->s_data = offer;
    dut->m_ready = bench.chance(scenario.ready_rate);
    bench.settle();

    if (!in_reset) {
      bool push = dut->s_valid && dut->s_ready;
      bool pop = dut->m_valid && dut->m_ready;

      if (dut->m_valid != !expected.empty()) {
        error = describe(bench.cycle(), "m_valid " + std::to_string(dut->m_valid) + " with " +
                                            std::to_string(expected.size()) + " held");
        return false;
      }
      bool room = expected.size() < kCapacity;
      if (dut->s_ready && !room) {
        error = describe(bench.cycle(), "s_ready while full");
        return false;
      }
      if (!dut->s_ready && room && !first_after_reset) {
        error = describe(bench.cycle(), "s_ready low with room");
        return false;
      }
#ifdef FIFO_DEPTH
      if (dut->count != expected.size()) {
        error = describe(bench.cycle(), "count " + std::to_string(dut->count) + " expected " +
                                            std::to_string(expected.size()));
        return false;
      }
#endif
      if (pop) {
        if (static_cast<uint64_t>(dut->m_data) != expected.front()) {
          error = describe(bench.cycle(), "data mismatch");
          return false;
        }
        expected.pop_front();
        delivered++;
      }
      if (push) {
        expected.push_back(offer);
        offering = false;
      }
      stall = (pop || expected.empty()) ? 0 : stall + 1;
      if (stall > kStallLimit) {
        error = describe(bench.cycle(), "watchdog, no progress");
        return false;
      }
      first_after_reset = false;
    }

    if (!bench.tick()) {
      error = describe(bench.cycle(), "assertion failed");
      return false;
    }

    if (in_reset) {
      expected.clear();
      offering = bench.chance(0.5) ? offering : false;
      reset_left--;
      first_after_reset = true;
    }
  }
  return true;
}

// full rate needs one transfer per clock once the pipe is primed
static bool run_full_rate(Bench& bench, std::string& error) {
  Vdut* dut = bench.dut();
  const int cycles = 1000;
  int pops = 0;
  uint64_t next_in = 0;
  uint64_t next_out = 0;

  dut->rst_n = 0;
  for (int i = 0; i < 2; i++) bench.tick();
  dut->rst_n = 1;
  for (int i = 0; i < cycles; i++) {
    dut->s_valid = 1;
    dut->s_data = next_in & kDataMask;
    dut->m_ready = 1;
    bench.settle();
    if (dut->s_valid && dut->s_ready) next_in++;
    if (dut->m_valid && dut->m_ready) {
      if (static_cast<uint64_t>(dut->m_data) != (next_out & kDataMask)) {
        error = "data mismatch at full rate";
        return false;
      }
      next_out++;
      pops++;
    }
    if (!bench.tick()) {
      error = "assertion failed at full rate";
      return false;
    }
  }
  if (pops < cycles - 3) {
    error = std::to_string(pops) + " transfers in " + std::to_string(cycles) + " clocks";
    return false;
  }
  return true;
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  const Scenario scenarios[] = {
      {"balanced", 0.5, 0.5, 0.0, 20000},
      {"fill", 0.9, 0.3, 0.0, 20000},
      {"drain", 0.3, 0.9, 0.0, 20000},
      {"saturated", 1.0, 1.0, 0.0, 20000},
      {"bursty ready", 1.0, 0.1, 0.0, 5000},
      {"reset under traffic", 0.7, 0.6, 0.01, 20000},
  };

  uint32_t seed = tally.run_each(scenarios, 1, run);

  Bench bench(seed);
  std::string error;
  bool ok = run_full_rate(bench, error);
  tally.record("full rate", ok, error);

  return tally.finish();
}
