#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "results.h"
#include "scrub_env.h"

#ifndef BUILD_NAME
#define BUILD_NAME "scrub"
#endif

namespace scrub {

namespace {

void report(const ScrubEnv& env) {
  std::printf("%llu commits, %llu holds, worst hold %llu clocks (bound %llu), %llu passes, worst full-rate pass %llu clocks, "
              "%llu L1 and %llu slice invalidations, %llu rate windows\n",
              static_cast<unsigned long long>(env.commits), static_cast<unsigned long long>(env.holds),
              static_cast<unsigned long long>(env.worst_hold), static_cast<unsigned long long>(env.worst_hold_allowance),
              static_cast<unsigned long long>(env.passes()), static_cast<unsigned long long>(env.worst_full_pass),
              static_cast<unsigned long long>(env.invalidates), static_cast<unsigned long long>(env.slice_invalidates),
              static_cast<unsigned long long>(env.rate_windows));
}

bool expect(bool condition, const std::string& what, std::string* why) {
  if (!condition && why->empty()) *why = what;
  return condition;
}

bool finish(ScrubEnv& env, std::string* why) {
  report(env);
  if (!env.ok()) *why = env.error;
  return env.ok() && why->empty();
}

// writes offered in the first enabled clock after each reset, none of which can alias
bool test_init(uint32_t seed, std::string* why) {
  Knobs knobs;
  knobs.write_rate = 0;
  ScrubEnv env(seed, knobs);
  for (int round = 0; round < 4 && env.ok(); round++) {
    env.begin_reset();
    env.run(3 + round);
    env.release();
    if (!env.run_until([&env] { return env.enabled(); }, kInitLimit + 8, "record clearing walk")) break;
    uint32_t slot = env.random_slot();
    env.write_version(slot, 1 + round);
    if (!env.run_until([&env] { return !env.write_pending(); }, 64, "first write after the walk")) break;
    env.run(3000 + 1000 * round);
  }
  return finish(env, why);
}

// random writes, a share of them aliasing, at full rate with every slice always ready
bool test_alias(uint32_t seed, std::string* why) {
  Knobs knobs;
  knobs.active_slots = 6;
  ScrubEnv env(seed, knobs);
  if (!env.start()) return finish(env, why);
  env.run(200000);
  expect(env.holds >= 5, "fewer than 5 aliasing writes were held", why);
  return finish(env, why);
}

// every version of one slot in turn at the lowest rate, so the counter wraps onto resident lines
bool test_wrap(uint32_t seed, std::string* why) {
  Knobs knobs;
  knobs.rate = 1;
  knobs.active_slots = 3;
  knobs.write_rate = 0;
  ScrubEnv env(seed, knobs);
  if (!env.start()) return finish(env, why);
  uint32_t slot = kSlots - 1;
  for (int i = 0; i < 3 * (1 << kVersionBits) && env.ok(); i++) {
    env.write_version(slot, env.current(slot) + 1);
    env.run_until([&env] { return !env.write_pending(); }, 3 * kHoldBound, "version bump");
    env.run(env.bench.below(40));
  }
  expect(env.holds >= 2, "the version counter wrapped without a held write", why);
  return finish(env, why);
}

// slices that refuse steps at random, at changing rates
bool test_stalls(uint32_t seed, std::string* why) {
  std::string first;
  for (uint32_t rate : {256u, 100u, 16u}) {
    Knobs knobs;
    knobs.rate = rate;
    knobs.ready_rate = 0.5;
    knobs.active_slots = 5;
    knobs.write_rate = 0.001;
    ScrubEnv env(seed + rate, knobs);
    if (!env.start()) return finish(env, why);
    env.run(rate == 16 ? 150000 : 100000);
    if (!finish(env, why)) return false;
  }
  return true;
}

// misses that outlive a whole pass must return before a held write is released
bool test_epochs(uint32_t seed, std::string* why) {
  Knobs knobs;
  knobs.long_miss_rate = 0.01;
  knobs.long_miss_latency = 12000;
  knobs.alias_rate = 0.7;
  ScrubEnv env(seed, knobs);
  if (!env.start()) return finish(env, why);
  env.run(200000);
  expect(env.holds >= 3, "fewer than 3 aliasing writes were held", why);
  return finish(env, why);
}

// pacing at both ends of SCRUB_RATE and between, then a held write at the lowest rate
bool test_rate(uint32_t seed, std::string* why) {
  for (uint32_t rate : {1u, 16u, 100u, 256u}) {
    Knobs knobs;
    knobs.rate = rate;
    knobs.alias_rate = 0;
    knobs.write_rate = 0.0005;
    ScrubEnv env(seed + rate, knobs);
    if (!env.start()) return finish(env, why);
    env.run(rate == 16 ? 80000 : 40000);
    if (rate >= 16) expect(env.passes() >= 1, "no pass completed at SCRUB_RATE " + std::to_string(rate), why);
    if (rate == 1) {
      // a held write runs at full rate although the setting is 1
      // the first commit of a slot sets o to the committed version, so commit twice before going back
      // The slot is one the traffic never writes. A random version written to a traffic slot can
      // leave o one above c, and then the bump itself aliases.
      uint32_t slot = kSlots / 2;

      // the traffic stops, and its last write is committed before the first directed one
      env.knobs.write_rate = 0;
      env.run_until([&env] { return !env.write_pending(); }, 2 * kHoldBound + 1000, "the last random write");
      if (!env.used(slot)) {
        env.write_version(slot, 1);
        env.run_until([&env] { return !env.write_pending(); }, 64, "first commit at rate 1");
      }
      uint32_t old = env.current(slot);
      env.write_version(slot, old + 1);
      env.run_until([&env] { return !env.write_pending(); }, 64, "bump at rate 1");
      env.run(20);
      env.write_version(slot, old);
      uint64_t before = env.passes();
      uint64_t held_before = env.holds;
      env.run_until([&env] { return !env.write_pending(); }, 2 * kHoldBound + 1000, "held write at rate 1");
      expect(env.passes() > before, "no pass completed while a write was held at SCRUB_RATE 1", why);
      expect(env.holds == held_before + 1, "the aliasing write at SCRUB_RATE 1 was not held", why);
    }
    if (!finish(env, why)) return false;
  }
  return true;
}

// resets in mid-pass and while a write is held
bool test_reset(uint32_t seed, std::string* why) {
  Knobs knobs;
  knobs.alias_rate = 0.8;
  knobs.write_rate = 0.01;
  ScrubEnv env(seed, knobs);
  if (!env.start()) return finish(env, why);
  int in_hold = 0;
  for (int round = 0; round < 8 && env.ok(); round++) {
    if (round % 2) {
      // the check of every write holds it for a few clocks, so wait for a hold that outlasts it
      for (int tries = 0; tries < 16 && env.ok() && !env.holding(); tries++) {
        env.run_until([&env] { return env.holding(); }, 200000, "a held write");
        env.run(kCheckLimit + 1);
      }
      env.run(env.bench.below(64));
      in_hold += env.holding();
    } else {
      env.run(1000 + env.bench.below(6000));
    }
    env.begin_reset();
    env.run(1 + env.bench.below(8));
    env.release();
    if (!env.run_until([&env] { return env.enabled(); }, kInitLimit + 8, "record clearing walk")) break;
    uint32_t slot = env.random_slot();
    env.write_version(slot, 7);
    env.run_until([&env] { return !env.write_pending(); }, 64, "first write after the walk");
  }
  std::printf("%d resets while a write was held\n", in_hold);
  expect(in_hold >= 2, "fewer than two resets met a held write", why);
  return finish(env, why);
}

}  // namespace

}  // namespace scrub

int main(int argc, char** argv) {
  uint32_t base_seed = 1;
  std::string known;
  std::vector<std::string> selected;
  for (int i = 1; i < argc; i++) {
    std::string argument = argv[i];
    if (argument == "--seed" && i + 1 < argc) {
      base_seed = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    } else if (argument == "--known" && i + 1 < argc) {
      known = argv[++i];
    } else {
      selected.push_back(argument);
    }
  }

  using Test = bool (*)(uint32_t, std::string*);
  const std::vector<std::pair<std::string, Test>> tests = {
      {"init", scrub::test_init},   {"alias", scrub::test_alias}, {"wrap", scrub::test_wrap},
      {"stalls", scrub::test_stalls}, {"epochs", scrub::test_epochs}, {"rate", scrub::test_rate},
      {"reset", scrub::test_reset},
  };

  ctc::Verdict verdict;
  if (!known.empty() && !verdict.load(known)) {
    std::printf("cannot read %s\n", known.c_str());
    verdict.record(BUILD_NAME, false, "known failure list missing");
    return verdict.finish();
  }
  std::printf("NUM_L1 %d NUM_SLICE %d NUM_SLOT %d VER_W %d\n", scrub::kL1s, scrub::kSlices, scrub::kSlots,
              scrub::kVersionBits);
  for (const auto& test : tests) {
    std::string name = std::string(BUILD_NAME) + "-" + test.first;
    if (!selected.empty() && std::find(selected.begin(), selected.end(), name) == selected.end()) continue;
    uint32_t seed = base_seed;
    for (char c : name) seed = seed * 31 + static_cast<uint8_t>(c);
    std::printf("test %s seed %u\n", name.c_str(), seed);
    std::string why;
    bool passed = test.second(seed, &why);
    verdict.record(name, passed, why);
  }
  return verdict.finish();
}
