#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <string>

inline std::string text(const char* format, ...) __attribute__((format(printf, 1, 2)));
inline std::string text(const char* format, ...) {
  char buffer[400];
  va_list arguments;
  va_start(arguments, format);
  std::vsnprintf(buffer, sizeof buffer, format, arguments);
  va_end(arguments);
  return buffer;
}

inline std::string hex(uint64_t value) { return text("0x%llx", static_cast<unsigned long long>(value)); }

// failures of one test, the first few printed as they happen
class Failures {
 public:
  explicit Failures(const std::string& name = "", int printed = 0) : name_(name), printed_(printed) {}

  void add(const std::string& message) {
    if (count_ == 0) first_ = message;
    count_++;
  }

  void add(uint64_t clock, const std::string& message) {
    add(message);
    if (count_ <= printed_) {
      std::printf("  %s: clock %llu: %s\n", name_.c_str(), static_cast<unsigned long long>(clock), message.c_str());
    }
  }

  void clear() {
    count_ = 0;
    first_.clear();
  }

  std::string take() {
    std::string first = first_;
    clear();
    return first;
  }

  bool ok() const { return count_ == 0; }
  const std::string& first() const { return first_; }

  std::string summary() const {
    if (count_ == 0) return "";
    return first_ + (count_ > 1 ? " (and " + std::to_string(count_ - 1) + " more)" : "");
  }

 private:
  std::string name_;
  int printed_;
  int count_ = 0;
  std::string first_;
};
