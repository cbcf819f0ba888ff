#pragma once

#include <cstdio>
#include <fstream>
#include <map>
#include <sstream>
#include <string>

namespace ctc {

// Test results against the list of known failures (dv/known_failures.txt: a test name,
// then its reason, one test per line). A listed test that fails is not counted as failed,
// and a listed test that passes is, so the list has to be kept true.
class Verdict {
 public:
  bool load(const std::string& path) {
    std::ifstream file(path);
    if (!file) return false;
    std::string line;
    while (std::getline(file, line)) {
      std::istringstream fields(line);
      std::string name;
      if (!(fields >> name) || name[0] == '#') continue;
      std::string reason;
      std::getline(fields, reason);
      size_t start = reason.find_first_not_of(" \t");
      known_[name] = start == std::string::npos ? "" : reason.substr(start);
    }
    return true;
  }

  void record(const std::string& name, bool ok, const std::string& detail) {
    auto listed = known_.find(name);
    if (listed == known_.end()) {
      if (ok) {
        passed_++;
        std::printf("PASS %s\n", name.c_str());
      } else {
        failed_++;
        std::printf("FAIL %s: %s\n", name.c_str(), detail.c_str());
      }
    } else if (ok) {
      failed_++;
      std::printf("FAIL %s: unexpected pass, the test is listed as a known failure\n", name.c_str());
    } else {
      known_failures_++;
      std::printf("KNOWN FAILURE %s: %s (%s)\n", name.c_str(), detail.c_str(),
                  listed->second.c_str());
    }
    std::fflush(stdout);
  }

  int finish() const {
    if (known_failures_) std::printf("%d known failures\n", known_failures_);
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return (failed_ == 0 && passed_ + known_failures_ > 0) ? 0 : 1;
  }

 private:
  std::map<std::string, std::string> known_;
  int passed_ = 0;
  int failed_ = 0;
  int known_failures_ = 0;
};

}  // namespace ctc
