#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <tuple>
#include <vector>

#include "../common/harness.h"

namespace l1 {

constexpr int kLanes = 4;
constexpr int kL1Id = 6;
constexpr int kSectorWords = 16;
constexpr int kMissIds = 32;
constexpr uint64_t kAddressMask = (1ull << 40) - 1;
constexpr uint64_t kInitLimit = 2048;
constexpr uint64_t kWatchdog = 20000;

// The L1 applies a broadcast in the clock after it arrives, which the table makes the first
// clock of the commit's B response. A quad accepted in that clock or later uses the new
// descriptor and an earlier one the old.
constexpr uint64_t kCommitDelay = 1;

// descriptor record
constexpr int kDescEnable = 0;
constexpr int kDescBase = 1;
constexpr int kDescPitch = 29;
constexpr int kDescTexel = 45;
constexpr int kDescComp = 47;
constexpr int kDescMeta = 48;
constexpr int kDescCtx = 76;
constexpr int kDescClear = 79;
constexpr int kDescVersion = 111;

// miss request
constexpr int kReqL1 = 0;
constexpr int kReqMissId = 3;
constexpr int kReqSlot = 8;
constexpr int kReqVersion = 18;
constexpr int kReqCtx = 26;
constexpr int kReqComp = 29;
constexpr int kReqClear = 30;
constexpr int kReqTile = 62;
constexpr int kReqLine = 94;
constexpr int kReqSector = 95;
constexpr int kReqMetaAddr = 96;
constexpr int kReqMetaNibble = 136;
constexpr int kReqOutdated = 137;

// sector fill
constexpr int kFillMissId = 3;
constexpr int kFillError = 8;
constexpr int kFillData = 9;

struct Descriptor {
  bool enable = false;
  uint64_t base = 0;
  uint32_t pitch = 0;
  int texel_log2 = 2;
  bool compressed = false;
  uint64_t meta_base = 0;
  int ctx = 0;
  uint32_t clear = 0;
  int version = 0;

  bool disabled() const { return !enable; }
  bool bad_format() const { return enable && compressed && texel_log2 != 2; }
  bool faulty() const { return disabled() || bad_format(); }
};

struct Sector {
  uint64_t tile = 0;
  int line = 0;
  int half = 0;
  uint64_t address = 0;
  uint64_t meta_address = 0;
  int meta_nibble = 0;
};

inline Sector locate(const Descriptor& desc, uint32_t x, uint32_t y) {
  Sector sector;
  uint64_t bx = static_cast<uint64_t>(x) << desc.texel_log2;
  uint64_t tx = bx >> 5;
  uint64_t ty = y >> 3;
  uint64_t offset = ty * (static_cast<uint64_t>(desc.pitch) * 512) + tx * 256;
  sector.tile = (desc.base + offset) & kAddressMask;
  sector.line = (y >> 2) & 1;
  sector.half = (bx >> 4) & 1;
  sector.address = sector.tile + sector.line * 128 + sector.half * 64;
  sector.meta_address = (desc.meta_base + (offset >> 9)) & kAddressMask;
  sector.meta_nibble = (offset >> 8) & 1;
  return sector;
}

// contents differ per slot and version, as if software rewrote the surface before each bump,
// so a hit on a stale or foreign line shows in the data
inline uint32_t sector_word(uint64_t address, int slot, int version, int word) {
  uint64_t value = address ^ (static_cast<uint64_t>(slot) << 40) ^
                   (static_cast<uint64_t>(version) << 52) ^
                   (static_cast<uint64_t>(word) * 0x9e3779b97f4a7c15ull);
  value ^= value >> 30;
  value *= 0xbf58476d1ce4e5b9ull;
  value ^= value >> 27;
  value *= 0x94d049bb133111ebull;
  value ^= value >> 31;
  return static_cast<uint32_t>(value);
}

struct Quad {
  uint64_t id = 0;
  int slot = 0;
  uint8_t lane_valid = 0xf;
  uint32_t x[kLanes] = {0, 0, 0, 0};
  uint32_t y[kLanes] = {0, 0, 0, 0};
};

struct Accepted {
  Quad quad;
  uint64_t accept_edge = 0;
  size_t first_descriptor = 0;
};

struct Completed {
  Quad quad;
  size_t descriptor = 0;
  bool faulty = false;
  uint8_t lane_error = 0;
  uint64_t accept_edge = 0;
  uint64_t response_edge = 0;
};

struct Commit {
  Descriptor desc;
  uint64_t bcast_edge = 0;
  uint64_t visible_edge = 0;
};

struct Miss {
  int id = 0;
  int slot = 0;
  int version = 0;
  int ctx = 0;
  uint64_t address = 0;
  bool outdated = false;
  bool held = false;
  bool error = false;
  uint64_t sent_edge = 0;
  uint64_t due_edge = 0;
  uint64_t fill_edge = 0;
  int epoch = -1;
};

struct StatCount {
  uint64_t hits = 0;
  uint64_t misses = 0;
};

class Env {
 public:
  explicit Env(uint32_t seed);

  // traffic shape
  double request_gap_chance = 0.0;
  double rsp_ready_chance = 1.0;
  double req_ready_chance = 1.0;
  double refill_ready_chance = 1.0;
  double fill_gap_chance = 0.0;
  double error_chance = 0.0;
  uint32_t fill_latency_min = 8;
  uint32_t fill_latency_max = 40;
  uint32_t refill_delay_min = 2;
  uint32_t refill_delay_max = 12;
  bool probe_handshakes = false;
  bool check_epochs = false;
  static bool trace_all;
  bool trace = trace_all;

  // directed control
  bool hold_fills = false;
  bool hold_refills = false;
  bool hold_requests = false;
  std::function<bool(const Miss&)> hold_miss;
  std::function<bool(const Miss&)> error_miss;
  std::function<uint32_t(const Miss&)> latency_of;

  Vdut* dut() { return bench_.dut(); }
  uint64_t edge() const { return bench_.cycle(); }
  bool failed() const { return failed_; }
  const std::string& why() const { return why_; }
  bool fail(const std::string& reason);

  void preload(int slot, const Descriptor& desc);
  void commit(int slot, const Descriptor& desc);
  const Descriptor& current(int slot) const;
  const std::vector<Commit>& history(int slot) const;

  uint64_t queue(Quad quad);
  size_t in_flight() const { return accepted_.size(); }
  bool idle() const { return to_send_.empty() && accepted_.empty(); }
  bool was_accepted(uint64_t id) const { return id + to_send_.size() < next_quad_id_; }

  bool start();
  bool reset_mid_traffic(int low_clocks, int walk_clocks = -1);
  bool step();
  bool run(uint64_t clocks);
  bool run_until_idle(uint64_t limit = 4000000);
  bool run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  void release_fills();
  void set_epoch(int value);

  const std::vector<Miss>& misses() const { return misses_; }
  size_t outstanding() const { return outstanding_.size(); }
  size_t peak_outstanding() const { return peak_outstanding_; }
  const std::vector<Completed>& completed() const { return completed_; }
  uint64_t last_errored_fill(int slot, int version, uint64_t address) const;
  const Completed* find_completed(uint64_t id) const;
  uint64_t first_accept_edge() const { return first_accept_edge_; }
  uint64_t last_accept_edge() const { return last_accept_edge_; }
  uint64_t responses() const { return responses_; }
  void clear_counters();

  const std::map<int, StatCount>& stat_reports() const { return stat_reports_; }
  std::map<int, StatCount> expected_stats() const;
  uint64_t disabled_pulses() const { return disabled_pulses_; }
  uint64_t bad_format_pulses() const { return bad_format_pulses_; }
  size_t distinct_sectors(const Quad& quad, const Descriptor& desc) const;

 private:
  struct Refill {
    int slot;
    uint64_t due;
  };

  using SectorKey = std::tuple<int, int, uint64_t>;

  bool sample_and_tick();
  void drive();
  void drive_idle_inputs();
  bool check_response(uint64_t now);
  bool check_miss(uint64_t now);
  void take_fill(uint64_t now);
  bool check_stability(uint64_t now);
  bool check_epoch_pending(uint64_t now);
  bool probe();
  bool lanes_match(const Accepted& accepted, const Descriptor& desc, uint8_t lane_error,
                   uint64_t now, std::string* problem);
  bool errored_fill_between(const SectorKey& key, uint64_t after, uint64_t until) const;
  bool line_abandoned_between(const SectorKey& key, uint64_t after, uint64_t before) const;
  size_t last_broadcast(int slot, size_t from, uint64_t now) const;
  void drop_traffic();
  void start_fill();
  void load_quad(const Quad& quad);
  std::string describe(const Quad& quad) const;

  Bench bench_;
  bool failed_ = false;
  std::string why_;

  std::map<int, std::vector<Commit>> history_;
  std::deque<std::pair<int, Descriptor>> pending_commits_;

  std::deque<Quad> to_send_;
  std::deque<Accepted> accepted_;
  std::vector<Completed> completed_;
  uint64_t next_quad_id_ = 1;
  bool offering_ = false;
  std::set<int> seen_slots_;

  std::vector<Miss> misses_;
  std::map<int, size_t> outstanding_;
  struct Pending {
    int id;
    uint64_t earliest_accept;
  };
  std::map<SectorKey, std::vector<Pending>> pending_sectors_;
  std::map<SectorKey, std::vector<uint64_t>> errored_fills_;
  size_t peak_outstanding_ = 0;
  bool fill_active_ = false;
  size_t fill_index_ = 0;

  std::deque<Refill> refills_;

  bool in_reset_ = false;
  uint64_t reset_edges_ = 0;
  bool enabled_ = false;
  int epoch_ = 0;
  std::vector<std::pair<uint64_t, int>> epoch_changes_;
  uint64_t quiet_since_ = 0;

  uint64_t last_progress_ = 0;
  uint64_t first_accept_edge_ = 0;
  uint64_t last_accept_edge_ = 0;
  uint64_t accepted_count_ = 0;
  uint64_t responses_ = 0;

  std::map<int, StatCount> stat_reports_;
  uint64_t disabled_pulses_ = 0;
  uint64_t bad_format_pulses_ = 0;

  // held payloads
  bool rsp_held_ = false;
  uint8_t rsp_lane_valid_ = 0;
  uint8_t rsp_lane_error_ = 0;
  uint32_t rsp_data_[kLanes * kSectorWords] = {};
  bool req_held_ = false;
  uint32_t req_data_[5] = {};
  bool refill_held_ = false;
  int refill_slot_ = 0;
};

}  // namespace l1
