#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "harness.h"
#include "mem_image.h"
#include "packets.h"
#include "report.h"
#include "tile_codec.h"

namespace l2 {

using wide_port::field;
using wide_port::set_field;

using namespace packet;

constexpr int kContexts = 8;
constexpr int kL1s = 8;
constexpr int kMissIds = 32;
constexpr int kEntries = 64;
constexpr int kSets = 128;
constexpr int kSectorBytes = 64;
constexpr uint64_t kInitLimit = 2048;
constexpr uint64_t kNever = UINT64_MAX;

using Sector = std::array<uint8_t, kSectorBytes>;

// L2 set of one line and slice of a tile, used only to aim stimulus at one set
uint32_t set_of(uint32_t tile, uint32_t line);
uint32_t slice_of(uint32_t tile);

struct SliceConfig {
  uint32_t part_mode = 0;
  uint32_t stereo_a = 0;
  uint32_t stereo_b = 1;
  uint32_t way_mask[kContexts];
  uint32_t weight[kContexts];
  uint32_t quota[kContexts];
  uint32_t floor[kContexts];
  uint32_t tb_rate[kContexts];
  uint32_t tb_depth[kContexts];
  uint32_t beat_cap = 256;

  SliceConfig();
  uint32_t reserve(int ctx) const { return floor[ctx] > 0 ? floor[ctx] : 1; }
};

struct Descriptor {
  uint64_t base = 0;
  uint32_t pitch = 8;
  uint32_t texel = 2;
  bool comp = false;
  uint64_t meta_base = 0;
  uint32_t ctx = 0;
  uint32_t clear = 0;
};

struct Request {
  uint32_t l1 = 0;
  int miss_id = -1;
  uint32_t slot = 0;
  uint32_t version = 0;
  uint32_t ctx = 0;
  bool comp = false;
  uint32_t clear = 0;
  uint32_t tile = 0;
  uint32_t line = 0;
  uint32_t sector = 0;
  uint64_t meta_addr = 0;
  bool meta_nibble = false;
  bool outdated = false;

  uint64_t meta_line() const { return meta_addr & ~uint64_t(31); }
  uint32_t first_beat() const { return line * 4 + sector * 2; }
};

struct Record {
  Request request;
  uint64_t queued = 0;
  uint64_t accepted = kNever;
  uint64_t answered = kNever;
  uint64_t generation = 0;
  bool error = false;
  bool abandoned = false;
  Sector data{};
};

struct ReadInfo {
  uint64_t serial = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t beats = 0;
  uint32_t ctx = 0;
  bool meta = false;
  uint32_t tile = UINT32_MAX;
  uint64_t issued = 0;
  int error_beat = -1;
  uint64_t error_at = kNever;
  uint64_t finished = kNever;
};

struct Traffic {
  double valid_rate = 0.8;
  double fill_ready_rate = 0.8;
  int blocked_delay = 2;
  uint64_t watchdog = 6000;
};

class SliceEnv {
 public:
  SliceEnv(uint32_t seed, const std::string& name);

  Bench bench;
  ctc::MemoryImage image;
  ctc::AxiMemory memory;
  SliceConfig config;
  Traffic traffic;
  std::mt19937 random;

  bool chance(double probability);
  uint32_t below(uint32_t limit);

  // configuration and descriptors
  void apply_config();
  void define_slot(uint32_t slot, const Descriptor& descriptor);
  void commit(uint32_t slot, uint32_t version);
  uint32_t version(uint32_t slot) const { return versions_[slot]; }

  // reset and initialization
  bool power_up(int clocks = 8);
  bool reset(int clocks);
  uint64_t enable_cycle() const { return enable_cycle_; }

  // requests
  Request make_request(uint32_t slot, uint32_t tile, uint32_t line, uint32_t sector, uint32_t l1) const;
  uint64_t send(const Request& request);
  const Record& record(uint64_t serial) const { return records_[serial]; }
  size_t requests() const { return records_.size(); }
  bool answered(uint64_t serial) const { return records_[serial].answered != kNever; }
  size_t outstanding() const { return queue_.size() + pending_.size() + (presenting_ ? 1 : 0); }
  size_t outstanding(uint32_t ctx) const;
  size_t outstanding_slot(uint32_t slot, uint32_t version) const;

  // memory image, with every generation of a rewritten tile kept for the check
  void write_tile(uint32_t tile, const TileBytes& bytes);
  void rewrite_tile(uint32_t tile);
  TileBytes tile_bytes(uint32_t tile) const;

  // clocking
  void step();
  void run(uint64_t clocks);
  bool wait_until(const std::function<bool()>& done, uint64_t limit);
  bool drain(uint64_t limit = 200000);

  // observations
  const std::vector<ReadInfo>& reads() const { return reads_; }
  uint32_t reads_of(uint32_t tile) const;
  uint32_t reads_of_meta(uint64_t line) const;
  uint64_t blocked_clocks(uint32_t ctx) const { return blocked_clocks_[ctx]; }
  uint32_t stat_hits(uint32_t ctx) const { return stat_hits_[ctx]; }
  uint32_t stat_misses(uint32_t ctx) const { return stat_misses_[ctx]; }
  uint32_t peak_ids(uint32_t ctx) const { return peak_ids_[ctx]; }
  bool blocked(uint32_t ctx) const { return (blocked_now_ >> ctx) & 1; }
  std::function<void(const ReadInfo&)> on_read;
  std::function<void(const ReadInfo&, uint32_t beat)> on_beat;

  // end-of-test checks of the counters and error pulses
  void check_counters();

  // results
  void fail(const std::string& message);
  bool ok() const { return failures_.ok(); }
  bool stalled() const { return stalled_; }
  std::string summary() const { return failures_.summary(); }
  std::string describe(const Request& request) const;

 private:
  struct Snapshot {
    uint64_t generation;
    TileBytes bytes;
  };

  void drive_config();
  void drive_request();
  void drive_axi();
  void take_fill(const std::array<uint32_t, kFillWords>& words);
  void issue_read(const ctc::AxiReadRecord& read);
  void beat_read(const ctc::AxiReadRecord& read, uint32_t beat);
  void abandon();
  bool expected_sector(const Record& record, std::vector<Sector>& candidates) const;
  bool error_allowed(const Record& record) const;
  int meta_code(const Request& request) const;

  bool config_dirty_ = true;
  std::map<uint32_t, Descriptor> slots_;
  uint32_t versions_[1024] = {};
  std::map<uint32_t, uint64_t> version_generation_;
  std::map<uint32_t, uint64_t> last_commit_;
  std::deque<std::pair<uint32_t, uint32_t>> bcasts_;

  std::vector<Record> records_;
  std::deque<uint64_t> queue_;
  bool presenting_ = false;
  uint64_t presented_ = 0;
  std::map<uint32_t, uint64_t> pending_;
  uint32_t busy_ids_[kL1s] = {};
  uint32_t next_id_[kL1s] = {};
  std::map<uint32_t, uint32_t> waiting_tiles_;
  std::map<uint64_t, uint32_t> waiting_meta_;
  std::map<uint32_t, uint32_t> tile_ctx_;
  std::map<uint64_t, uint32_t> meta_ctx_;
  std::map<uint32_t, Request> tile_request_;

  uint64_t generation_ = 0;
  std::map<uint32_t, std::vector<Snapshot>> snapshots_;

  std::vector<ReadInfo> reads_;
  std::map<uint64_t, size_t> read_index_;
  std::map<uint32_t, uint32_t> id_reads_;
  std::set<uint32_t> ids_[kContexts];
  uint32_t peak_ids_[kContexts] = {};

  bool enable_ = false;
  uint64_t enable_cycle_ = 0;
  int reset_remaining_ = 0;
  int reset_held_ = 0;
  uint64_t release_cycle_ = 0;
  bool init_seen_ = false;
  std::deque<uint32_t> blocked_history_;
  uint32_t blocked_now_ = 0;
  bool fill_stalled_ = false;
  std::array<uint32_t, kFillWords> stalled_fill_{};

  uint64_t accepted_[kContexts] = {};
  uint64_t beats_[kContexts] = {};
  uint64_t blocked_clocks_[kContexts] = {};
  uint32_t stat_hits_[kContexts] = {};
  uint32_t stat_misses_[kContexts] = {};
  uint64_t stat_beats_[kContexts] = {};
  uint32_t err_read_ = 0;
  uint32_t err_meta_read_ = 0;
  uint32_t err_decode_ = 0;
  uint32_t decode_errors_expected_ = 0;
  uint32_t errored_data_reads_ = 0;
  uint32_t errored_meta_reads_ = 0;
  bool memory_flagged_ = false;

  uint64_t last_progress_ = 0;
  bool stalled_ = false;
  Failures failures_;
};

}  // namespace l2
