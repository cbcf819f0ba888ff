#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <string>
#include <vector>

#include "../model/results.h"

template <typename Fixture>
struct NamedTest {
  const char* name;
  uint32_t seed;
  void (*run)(Fixture&);
};

// the tests named on the command line, or all, each on a fresh fixture made from its seed and name
template <typename Fixture, size_t Count, typename Report>
int run_test_list(int argc, char** argv, const NamedTest<Fixture> (&tests)[Count], Report report) {
  std::vector<std::string> selected;
  std::string known;
  long seed_override = -1;
  for (int index = 1; index < argc; index++) {
    std::string argument = argv[index];
    if (argument == "--known" && index + 1 < argc) {
      known = argv[++index];
    } else if (argument == "--seed" && index + 1 < argc) {
      seed_override = std::strtol(argv[++index], nullptr, 0);
    } else if (argument == "--list") {
      for (const auto& test : tests) std::printf("%s\n", test.name);
      return 0;
    } else if (argument.rfind("+", 0) == 0) {
      continue;
    } else {
      selected.push_back(argument);
    }
  }

  ctc::Verdict verdict;
  if (!known.empty() && !verdict.load(known)) {
    std::printf("cannot read %s\n", known.c_str());
    return 1;
  }
  for (const auto& name : selected) {
    bool found = false;
    for (const auto& test : tests) found |= name == test.name;
    if (!found) {
      std::printf("unknown test %s\n", name.c_str());
      return 1;
    }
  }

  for (const auto& test : tests) {
    if (!selected.empty() && std::find(selected.begin(), selected.end(), test.name) == selected.end()) continue;
    uint32_t seed = seed_override >= 0 ? uint32_t(seed_override) : test.seed;
    std::printf("test %s seed %u\n", test.name, seed);
    std::fflush(stdout);
    auto fixture = std::make_unique<Fixture>(seed, test.name);
    test.run(*fixture);
    report(*fixture);
    verdict.record(test.name, fixture->ok(), fixture->summary());
  }
  return verdict.finish();
}
