#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "harness.h"
#include "page_tables.h"
#include "report.h"

namespace xlate {

constexpr int kContexts = 8;
constexpr int kIds = 64;
constexpr int kBeatWords = 8;

// An invalidation is complete once its last tile read has its last beat. The unit may take
// this many clocks more to pulse inval_done before the bench reports it late.
constexpr uint64_t kDoneSlack = 64;

enum TileState { kNoTile, kTileQueued, kParked, kLeft, kTileDone, kFailed };

// one lifetime of an MSHR entry, which is also its AXI ID
struct Entry {
  bool live = false;
  int ctx = 0;
  bool has_meta = false;
  bool has_tile = false;
  uint64_t meta_address = 0;
  uint64_t va = 0;
  int length = 7;
  bool meta_presented = false;
  bool meta_done = false;
  TileState tile = kNoTile;
  uint64_t tile_release = 0;
  bool translated = false;
  int take_epoch = 0;
  uint64_t taken = 0;
  uint64_t left = 0;
  uint64_t finished = 0;
  bool left_translated = false;
  bool must_fail = false;
  int walk_reads = 0;
};

struct Walk {
  int ctx = 0;
  uint32_t page = 0;
  int id = 0;
  int epoch = 0;
  bool ambiguous = false;
  uint64_t started = 0;
  bool waiting_level2 = false;
  uint64_t level2_address = 0;
  bool finished = false;
  int reads_out = 0;
};

struct MemoryRead {
  int id = 0;
  int ctx = 0;
  uint64_t address = 0;
  int length = 0;
  bool meta = false;
  bool tile = false;
  int walk = -1;
  int level = 0;
  uint64_t entry_address = 0;
  uint64_t words[4] = {};
  int error_beat = -1;
  uint64_t due = 0;
  int next_beat = 0;
  int log = -1;
};

struct FaultRecord {
  int ctx = 0;
  uint32_t page = 0;
  int kind = 0;
  uint64_t clock = 0;
  uint64_t active_until = 0;
  bool ambiguous = false;
  bool reported = false;
};

struct WalkRead {
  uint64_t clock;
  int id;
  int ctx;
  int level;
  uint64_t address;
  int walk;
  uint32_t page;
  uint64_t returned;
};

struct FaultReport {
  uint64_t clock;
  int ctx;
  uint32_t page;
  int kind;
};

// how the page tables of a context change at an invalidation
enum Rewrite { kKeep, kInPlace, kNewLevel2, kFresh };

// virtual space of one context: level-1 regions and pages, each with the validity it should have
struct Space {
  std::vector<uint32_t> regions;
  std::vector<bool> region_valid;
  std::vector<uint32_t> pages;
  std::vector<bool> page_valid;
};

struct Knobs {
  // MSHR side
  double generate_rate = 0.0;
  double present_rate = 1.0;
  double meta_share = 0.4;
  double meta_only_share = 0.1;
  double short_tile_share = 0.2;
  double back_to_back_share = 0.7;
  int tile_gap = 40;
  uint8_t active = 0xff;
  int ids_per_ctx = 0;

  // memory port and memory
  double ready_rate[kContexts] = {1, 1, 1, 1, 1, 1, 1, 1};
  int queue_depth[kContexts] = {8, 8, 8, 8, 8, 8, 8, 8};
  // a blocked context's queue takes and issues nothing, a held one takes reads but issues none
  uint8_t blocked = 0;
  uint8_t held = 0;
  double issue_rate = 1.0;
  int latency_low = 20;
  int latency_high = 60;
  double beat_rate = 1.0;
  double walk_error_rate = 0.0;
  double data_error_rate = 0.0;

  // invalidations and table changes
  double inval_rate = 0.0;
  double enable_toggle_rate = 0.0;
  double flip_rate = 0.0;
};

class Env {
 public:
  Env(uint32_t seed, const char* name);

  Bench& bench() { return bench_; }
  Vdut* dut() { return bench_.dut(); }
  uint64_t now() const { return bench_.cycle(); }
  bool ok() const { return failures_.ok(); }
  std::string summary() const { return failures_.summary(); }
  void fail(const std::string& message) { failures_.add(bench_.cycle(), message); }
  void trace(const std::string& message) const;

  Knobs knobs;

  // tables and configuration, applied at once before traffic or with a pulse later
  void build_space(int ctx, int regions, int pages, double invalid_regions, double invalid_pages);
  // validity of a page in the tables built next
  void set_page_valid(int ctx, uint32_t page, bool valid);
  void configure(int ctx, bool enable, Rewrite rewrite);
  const TableSet& tables(int ctx) const { return tables_[ctx].back(); }
  const Space& space(int ctx) const { return spaces_[ctx]; }
  uint64_t tile_address(uint32_t page);
  uint32_t pick_page(int ctx, bool mapped);

  // an invalidation in the next clock, with the changes made in that clock
  void invalidate(uint8_t mask, Rewrite rewrite, bool toggle_enable = false);
  bool inval_pending() const { return inval_pending_ || pulse_requested_; }

  void reset(int clocks);
  int read(int ctx, uint64_t address, bool meta, bool tile, int length = 7, int gap = 0);
  bool id_free(int id) const { return !entries_[id].live; }
  bool step();
  bool run(uint64_t clocks);
  bool drain(uint64_t limit);
  bool wait_until(const std::function<bool()>& done, uint64_t limit);
  void final_checks();
  void print_counts() const;

  // latency and errors of reads reaching the memory, chosen per read where set
  std::function<int(const MemoryRead&)> latency_of;
  std::function<bool(const MemoryRead&)> error_of;

  // the entry of an ID, or its last lifetime once freed
  const Entry& last(int id) const { return entries_[id].live ? entries_[id] : retired_[id]; }
  const std::vector<WalkRead>& walk_reads() const { return walk_reads_; }
  const std::vector<FaultReport>& fault_reports() const { return fault_reports_; }
  int walk_pulses(int ctx) const { return walk_pulses_[ctx]; }
  uint64_t inval_done_clock() const { return inval_done_clock_; }
  uint64_t last_beat_clock(int id) const { return last_beat_[id]; }
  bool quiet() const;

 private:
  void apply_pulse();
  void build_tables(int ctx, Rewrite rewrite);
  void drive_config();
  void release_tiles();
  void generate();
  int free_id(int ctx);
  void choose_beat();
  void take_read(int id, int ctx, uint64_t address, int length, bool meta);
  void own_read();
  void walk_read(int id, int ctx, uint64_t address, int length);
  void tile_leaves(int id, int ctx, uint64_t address, int length);
  void beat();
  void walk_beat(MemoryRead& read);
  void data_beat(MemoryRead& read);
  void fault();
  void fault_report();
  void inval_done();
  void check_hold();
  void memory_side();
  void free_entries();
  uint64_t data_word(const MemoryRead& read, int beat, int word) const;
  bool ambiguous_beat(int ctx, int epoch) const;

  Bench bench_;
  std::string name_;
  Failures failures_;
  TableMemory memory_;

  std::vector<TableSet> tables_[kContexts];
  std::vector<uint64_t> epoch_start_[kContexts];
  Space spaces_[kContexts];
  std::set<uint32_t> level1_loaded_[kContexts];
  std::set<uint32_t> mapped_seen_[kContexts];

  Entry entries_[kIds];
  std::deque<int> mshr_queue_[kContexts];
  std::deque<MemoryRead> port_queue_[kContexts];
  std::deque<MemoryRead> bus_[kIds];
  std::vector<Walk> walks_;
  std::vector<FaultRecord> records_;
  uint8_t ready_ = 0xff;
  int issue_pointer_ = 0;

  bool beat_valid_ = false;
  int beat_id_ = 0;
  int presented_id_ = -1;
  bool presented_meta_ = false;
  bool pass_through_ = false;

  bool pulse_requested_ = false;
  uint8_t pulse_mask_ = 0;
  Rewrite pulse_rewrite_ = kKeep;
  bool pulse_toggle_ = false;
  bool inval_pending_ = false;
  uint8_t inval_mask_ = 0;
  uint64_t inval_clock_ = 0;
  uint64_t inval_done_clock_ = 0;
  uint64_t inval_settled_ = 0;
  std::set<int> inval_reads_;
  std::set<int> inval_optional_;

  uint64_t id_hold_seen_ = 0;
  uint8_t s_rd_ready_seen_ = 0;
  int walk_pulses_[kContexts] = {};
  int walks_seen_[kContexts] = {};
  uint64_t last_beat_[kIds] = {};
  std::vector<WalkRead> walk_reads_;
  std::vector<FaultReport> fault_reports_;
  bool exact_walks_ = true;
  bool tracing_ = false;
  Entry retired_[kIds];

  uint64_t taken_count_ = 0;
  uint64_t done_count_ = 0;
  uint64_t pass_count_ = 0;
  uint64_t translated_count_ = 0;
  uint64_t hit_count_ = 0;
  uint64_t fault_count_[3] = {};
  uint64_t failed_count_ = 0;
  uint64_t discarded_beats_ = 0;
  uint64_t pulse_count_ = 0;
  uint64_t longest_inval_ = 0;
  uint64_t data_beats_ = 0;
};

}  // namespace xlate
