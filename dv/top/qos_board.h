#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <vector>

#include "top_env.h"

namespace top {

constexpr int kMshrEntries = 64;

// What the memory ports show of MSHR use and arbitration. An ID with a read outstanding is
// an MSHR entry in use, so the entries counted here per slice and context are a lower
// bound of those the slice holds, and must stay within the quota and floor rules.
class QosBoard {
 public:
  explicit QosBoard(TopEnv& env);
  ~QosBoard();

  // gaps of one context: beats of other contexts' reads accepted between two of its reads
  // on a port, and clocks between the first offers of those two reads
  void watch(int context) { watched_ = context; }
  void open_window();
  void close_window();

  uint32_t in_flight(int slice, int context) const { return in_flight_[slice][context]; }
  uint32_t peak(int slice, int context) const { return peak_[slice][context]; }
  uint64_t window_beats(int context) const { return window_beats_[context]; }
  uint64_t window_port_beats(int slice, int context) const { return port_beats_[slice][context]; }
  uint64_t window_reads(int context) const { return window_reads_[context]; }
  uint64_t window_clocks() const { return window_end_ - window_start_; }

  const std::vector<uint64_t>& gap_beats() const { return gap_beats_; }
  const std::vector<uint64_t>& gap_clocks() const { return gap_clocks_; }
  uint64_t longest_gap_beats(int slice) const { return longest_beats_[slice]; }
  uint64_t longest_gap_clocks(int slice) const { return longest_clocks_[slice]; }

 private:
  struct Entry {
    int context = 0;
    int reads = 0;
  };

  void issue(int slice, const AxiReadRecord& read);
  void beat(int slice, const AxiReadRecord& read, uint32_t index);

  TopEnv& env_;
  std::vector<std::function<void(const AxiReadRecord&)>> saved_issue_;
  std::vector<std::function<void(const AxiReadRecord&, uint32_t)>> saved_beat_;

  std::map<uint32_t, Entry> entries_[kSlices];
  uint32_t in_flight_[kSlices][kNumContexts] = {};
  uint32_t peak_[kSlices][kNumContexts] = {};

  bool open_ = false;
  uint64_t window_start_ = 0;
  uint64_t window_end_ = 0;
  uint64_t window_beats_[kNumContexts] = {};
  uint64_t window_reads_[kNumContexts] = {};
  uint64_t port_beats_[kSlices][kNumContexts] = {};

  int watched_ = -1;
  bool seen_[kSlices] = {};
  uint64_t others_since_[kSlices] = {};
  uint64_t last_offer_[kSlices] = {};
  uint64_t longest_beats_[kSlices] = {};
  uint64_t longest_clocks_[kSlices] = {};
  std::vector<uint64_t> gap_beats_;
  std::vector<uint64_t> gap_clocks_;
};

}  // namespace top
