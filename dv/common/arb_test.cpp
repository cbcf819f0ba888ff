#include <string>

#include "harness.h"

static const unsigned kRequesters = ARB_N;
static const uint64_t kCycles = 50000;

struct Scenario {
  const char* name;
  double request_rate;
  double hold_rate;
  double advance_rate;
  double reset_rate;
};

static bool run(Bench& bench, const Scenario& scenario, std::string& error) {
  Vdut* dut = bench.dut();
  unsigned pointer = 0;
  uint32_t req = 0;
  unsigned grants[kRequesters] = {};

  dut->rst_n = 0;
  dut->req = 0;
  dut->advance = 0;
  for (int i = 0; i < 3; i++) bench.tick();

  for (uint64_t step = 0; step < kCycles; step++) {
    bool in_reset = bench.chance(scenario.reset_rate);

    if (!bench.chance(scenario.hold_rate)) {
      req = 0;
      for (unsigned i = 0; i < kRequesters; i++) {
        if (bench.chance(scenario.request_rate)) req |= 1u << i;
      }
    }
    dut->rst_n = in_reset ? 0 : 1;
    dut->req = req;
    dut->advance = 0;
    bench.settle();

    // reference pick, first requester at or after the pointer
    bool want_valid = req != 0;
    unsigned want_idx = 0;
    for (unsigned offset = 0; offset < kRequesters; offset++) {
      unsigned candidate = (pointer + offset) % kRequesters;
      if ((req >> candidate) & 1u) {
        want_idx = candidate;
        break;
      }
    }
    uint32_t want_grant = want_valid ? (1u << want_idx) : 0;

    if (dut->grant_valid != want_valid || dut->grant != want_grant ||
        (want_valid && dut->grant_idx != want_idx)) {
      error = "cycle " + std::to_string(bench.cycle()) + ": req " + std::to_string(req) +
              " pointer " + std::to_string(pointer) + " grant " + std::to_string(dut->grant) +
              " expected " + std::to_string(want_grant);
      return false;
    }

    bool advance = want_valid && bench.chance(scenario.advance_rate);
    dut->advance = advance;
    bench.settle();

    if (!bench.tick()) {
      error = "cycle " + std::to_string(bench.cycle()) + ": assertion failed";
      return false;
    }

    if (in_reset) {
      pointer = 0;
    } else if (advance) {
      grants[want_idx]++;
      pointer = (want_idx + 1) % kRequesters;
    }
  }

  // every requester is served when all request
  if (scenario.request_rate >= 1.0 && scenario.reset_rate == 0.0) {
    for (unsigned i = 1; i < kRequesters; i++) {
      int difference = static_cast<int>(grants[i]) - static_cast<int>(grants[0]);
      if (difference > 1 || difference < -1) {
        error = "unequal service under full load";
        return false;
      }
    }
  }
  return true;
}

int main(int argc, char** argv) {
  const Scenario scenarios[] = {
      {"sparse", 0.2, 0.0, 0.8, 0.0},
      {"dense", 0.8, 0.0, 0.5, 0.0},
      {"held requests", 0.5, 0.9, 0.3, 0.0},
      {"all requesting", 1.0, 1.0, 1.0, 0.0},
      {"reset under traffic", 0.6, 0.5, 0.7, 0.01},
  };

  return run_scenarios(argc, argv, scenarios, 11, run);
}
