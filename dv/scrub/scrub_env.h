#pragma once

#include <bitset>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "harness.h"

namespace scrub {

#ifndef NUM_L1
#define NUM_L1 8
#endif
#ifndef NUM_SLICE
#define NUM_SLICE 4
#endif
#ifndef NUM_SLOT
#define NUM_SLOT 1024
#endif
#ifndef VER_W
#define VER_W 8
#endif

constexpr int kL1s = NUM_L1;
constexpr int kSlices = NUM_SLICE;
constexpr int kSlots = NUM_SLOT;
constexpr int kVersionBits = VER_W;
constexpr uint32_t kVersionMask = (1u << VER_W) - 1;
constexpr int kSlotBits = 10;
constexpr int kL1Lines = 256;
constexpr int kL2Lines = 2048;
constexpr int kMetaLines = 256;
constexpr int kSteps = 2048;
constexpr uint64_t kInitLimit = 2048;
constexpr uint64_t kFullPass = 4096;
constexpr uint64_t kHoldBound = 8192;
// A write that cannot alias is released at most 5 clocks after pending_valid rises, when two
// L1 answers and the record of the previous commit take the record port ahead of its check.
constexpr uint64_t kCheckLimit = 5;
// the scrubber's copy of a version lags the commit by the pipeline between done and compare
constexpr uint64_t kSettle = 8;
constexpr uint64_t kInvalidateLimit = 16;
constexpr uint64_t kStepLimit = 8;
constexpr uint32_t kNoVersion = UINT32_MAX;

struct Line {
  bool valid = false;
  uint32_t slot = 0;
  uint32_t version = 0;
  uint64_t created = 0;
};

struct Miss {
  uint32_t epoch = 0;
  uint64_t allocated = 0;
  uint64_t returns = 0;
};

struct Knobs {
  uint32_t rate = 256;
  // slots used by the traffic, the first ones of the table, plus two at its end
  int active_slots = 4;
  double l1_alloc_rate = 0.05;
  double slice_install_rate = 0.05;
  double miss_rate = 0.5;
  int miss_latency_min = 5;
  int miss_latency_max = 400;
  double long_miss_rate = 0.0;
  int long_miss_latency = 12000;
  double ready_rate = 1.0;
  double write_rate = 0.002;
  double alias_rate = 0.4;
  // judge hold lengths and pass lengths against the full-rate bounds
  bool strict_bounds = true;
};

// A pass as seen at the slice sweep ports: from the offer of its first step until every
// slice has taken all 2048 steps.
struct Pass {
  uint64_t start = 0;
  uint64_t end = 0;
  bool held_throughout = true;
};

class ScrubEnv {
 public:
  ScrubEnv(uint32_t seed, const Knobs& knobs);

  Bench bench;
  Knobs knobs;
  std::string error;

  Vdut* dut() { return bench.dut(); }
  uint64_t now() const { return bench.cycle(); }
  bool ok() const { return error.empty(); }
  void fail(const std::string& what);

  // reset for some clocks and wait for init_done
  bool start(int reset_clocks = 5);
  void begin_reset();
  void release();
  bool wait_init();
  void step();
  void run(uint64_t clocks);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);

  // version writes
  bool write_pending() const { return pending_ || commit_stage_ >= 0; }
  bool holding() const { return pending_ && held_; }
  bool enabled() const { return enable_; }
  void write_version(uint32_t slot, uint32_t version);
  bool used(uint32_t slot) const { return !history_[slot].spans.empty(); }
  uint32_t current(uint32_t slot) const { return used(slot) ? history_[slot].spans.back().version : 0; }
  uint32_t aliasing_version(uint32_t slot);
  bool must_hold(uint32_t slot, uint32_t version) const;
  bool may_hold(uint32_t slot, uint32_t version) const;
  uint32_t random_slot();

  // figures for the log
  uint64_t passes() const { return passes_.size(); }
  uint64_t commits = 0;
  uint64_t holds = 0;
  uint64_t worst_hold = 0;
  uint64_t worst_hold_allowance = 0;
  uint64_t invalidates = 0;
  uint64_t slice_invalidates = 0;
  uint64_t worst_full_pass = 0;
  uint64_t rate_windows = 0;
  bool traffic = true;

 private:
  struct Span {
    uint32_t version;
    uint64_t start;
    uint64_t end;
  };
  struct SlotHistory {
    std::vector<Span> spans;
    uint64_t released = 0;
  };
  struct SweepRead {
    bool valid = false;
    uint32_t line = 0;
    Line state;
  };
  struct ExpectedInvalidate {
    int l1;
    uint32_t line;
    uint32_t slot;
    uint32_t version;
    uint64_t deadline;
  };
  struct SliceStep {
    int slice;
    uint32_t index;
    uint64_t due;
  };

  void drive();
  bool clock_is_done() const;
  void observe(uint64_t clock);
  void update(uint64_t clock);
  void check_quiet();
  void on_commit_read(uint64_t clock);
  void check_release(uint64_t clock);
  void observe_l1(uint64_t clock);
  void observe_slices(uint64_t clock);
  void apply_step(const SliceStep& step);
  void end_pass(uint64_t clock);
  void check_coverage(uint64_t clock);
  void reset_models(uint64_t clock);
  uint64_t horizon(uint32_t slot, int passes_back) const;
  std::vector<uint32_t> versions_between(uint32_t slot, uint64_t first, uint64_t last) const;
  bool in_interval(uint32_t version, uint32_t oldest, uint32_t now_current) const;

  bool in_reset_ = true;
  bool enable_ = false;
  bool init_seen_ = false;
  uint64_t release_clock_ = 0;
  uint64_t reset_clock_ = 0;

  // descriptor table
  bool pending_ = false;
  uint32_t pending_slot_ = 0;
  uint32_t pending_version_ = 0;
  uint64_t pending_since_ = 0;
  uint64_t held_since_ = 0;
  bool held_ = false;
  bool pending_must_hold_ = false;
  uint64_t returned_before_hold_ = 0;
  bool pending_may_hold_ = false;
  int commit_stage_ = -1;
  uint64_t commit_read_ = 0;
  uint32_t commit_slot_ = 0;
  uint32_t commit_version_ = 0;
  bool done_now_ = false;
  uint64_t last_held_clock_ = 0;

  // reference of the scrubber's records; a slot has no span and no view before its first commit
  std::vector<SlotHistory> history_;
  std::vector<uint32_t> shadow_;
  std::vector<std::vector<uint32_t>> l1_view_;
  std::vector<uint64_t> committed_at_;

  // sweep targets
  std::vector<std::vector<Line>> l1_lines_;
  std::vector<std::vector<Line>> l2_lines_;
  std::vector<std::vector<Line>> meta_lines_;
  std::vector<std::vector<Miss>> misses_;
  std::vector<SweepRead> sweep_read_;
  std::vector<SweepRead> sweep_answer_;
  std::vector<std::vector<uint64_t>> l1_swept_;
  std::deque<ExpectedInvalidate> expected_;
  std::deque<SliceStep> steps_;
  uint32_t epoch_ = 0;

  // slice sweep handshake and passes
  std::vector<bool> slice_ready_;
  std::vector<bool> slice_valid_before_;
  std::vector<bool> slice_taken_;
  uint32_t offered_index_ = 0;
  bool index_open_ = false;
  std::vector<int> pass_count_;
  std::vector<std::bitset<kSteps>> pass_seen_;
  std::vector<Pass> passes_;
  bool pass_open_ = false;
  Pass current_pass_;
  uint64_t last_pass_end_ = 0;
  bool coverage_due_ = false;
  uint64_t coverage_since_ = 0;
  std::deque<uint64_t> offers_;
  std::vector<uint32_t> previous_index_;
  int reset_edges_ = 0;
  std::vector<std::pair<int, uint32_t>> invalidate_now_;
};

}  // namespace scrub
