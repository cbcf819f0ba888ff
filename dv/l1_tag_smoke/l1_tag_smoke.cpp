#include <algorithm>
#include <cstdlib>
#include <cinttypes>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "../common/harness.h"

namespace {

constexpr int kLanes = 4;
constexpr int kL1Id = 5;
constexpr uint64_t kAddrMask = (uint64_t(1) << 40) - 1;
constexpr uint64_t kWatchdog = 400000;

// miss request fields
constexpr int kReqL1 = 0, kReqMissId = 3, kReqSlot = 8, kReqVersion = 18, kReqCtx = 26;
constexpr int kReqComp = 29, kReqClear = 30, kReqTile = 62, kReqLine = 94, kReqSector = 95;
constexpr int kReqMeta = 96, kReqNibble = 136, kReqOutdated = 137, kReqWidth = 138;

struct Desc {
  bool enable = true;
  uint64_t base = 0;
  uint32_t pitch = 1;  // 512-byte units
  int texel = 2;       // log2 bytes
  bool comp = false;
  uint64_t meta = 0;
  int ctx = 0;
  uint32_t clear = 0;
  int version = 0;

  void pack(uint32_t* words) const {
    uint32_t value[2];
    for (int i = 0; i < 4; i++) words[i] = 0;
    auto put = [&](int lsb, int width, uint64_t field) {
      value[0] = uint32_t(field);
      value[1] = uint32_t(field >> 32);
      put_bits(words, lsb, width, value);
    };
    put(0, 1, enable);
    put(1, 28, base >> 12);
    put(29, 16, pitch);
    put(45, 2, texel);
    put(47, 1, comp);
    put(48, 28, meta >> 12);
    put(76, 3, ctx);
    put(79, 32, clear);
    put(111, 8, version);
  }
};

struct Quad {
  int slot = 0;
  unsigned lane_valid = 0xF;
  int x[kLanes] = {0, 0, 0, 0};
  int y[kLanes] = {0, 0, 0, 0};
};

// reference lane address
struct Lane {
  uint64_t sector = 0;
  uint64_t tile = 0;
  int line = 0;
  int half = 0;
  int bank = 0;
  uint64_t meta = 0;
  int nibble = 0;
};

Lane reference_lane(const Desc& d, int x, int y) {
  Lane lane;
  uint64_t bx = uint64_t(x) << d.texel;
  uint64_t tx = bx >> 5;
  uint64_t ty = uint64_t(y) >> 3;
  uint64_t offset = ty * d.pitch * 512 + tx * 256;
  lane.tile = (d.base + offset) & kAddrMask;
  lane.line = (y >> 2) & 1;
  lane.half = (bx >> 4) & 1;
  lane.sector = lane.tile + lane.line * 128 + lane.half * 64;
  lane.bank = int((lane.sector >> 7) & 3);
  lane.meta = (d.meta + (offset >> 9)) & kAddrMask;
  lane.nibble = int((offset >> 8) & 1);
  return lane;
}

struct Expect {
  Quad quad;
  Desc desc;
  bool error = false;
  Lane lane[kLanes];
  int distinct = 0;
};

struct RobEntry {
  unsigned lane_valid = 0;
  unsigned lane_error = 0;
  int line[kLanes] = {0, 0, 0, 0};
  int half[kLanes] = {0, 0, 0, 0};
};

struct Fill {
  uint64_t due = 0;
  int id = 0;
  uint64_t sector = 0;
  bool error = false;
};

struct Request {
  uint64_t sector = 0;
  int version = 0;
  bool outdated = false;
  uint64_t cycle = 0;
};

struct Stat {
  int hits = 0;
  int misses = 0;
  int ctx = 0;
};

struct SweepAnswer {
  uint64_t cycle = 0;
  bool valid = false;
  int slot = 0;
  int version = 0;
};

struct Invalidate {
  uint64_t at = 0;
  int line = 0;
  int slot = 0;
  int version = 0;
};

enum SectorState { kInvalid, kValid, kError };

class Env {
 public:
  explicit Env(Bench& bench) : bench_(bench), dut_(bench.dut()) {
    for (auto& line : state_) line[0] = line[1] = kInvalid;
  }

  // configuration of the stand-ins
  std::map<int, Desc> table;
  size_t rob_capacity = 64;
  bool hold_fills = false;
  int fill_delay_min = 20;
  int fill_delay_max = 60;
  double request_ready = 1.0;
  double rob_stall = 0.0;
  double fill_error = 0.0;
  std::set<uint64_t> error_sectors;

  // observations
  std::deque<Quad> to_send;
  uint64_t accepted = 0;
  uint64_t retired = 0;
  uint64_t requests = 0;
  uint64_t outdated_requests = 0;
  uint64_t refills = 0;
  uint64_t error_lanes = 0;
  uint64_t slot_disabled_pulses = 0;
  uint64_t bad_format_pulses = 0;
  uint64_t first_accept_cycle = 0;
  uint64_t last_accept_cycle = 0;
  std::vector<Stat> stats;
  std::vector<std::string> faults;
  std::vector<Request> request_log;
  uint64_t bcast_cycle = 0;
  std::vector<uint64_t> accept_cycles;
  std::vector<uint64_t> push_cycles;
  std::vector<RobEntry> pushes;

  // scrubber stand-in: a line read every clock while sweep_line is set, invalidates when due
  int sweep_line = -1;
  std::vector<SweepAnswer> sweep_answers;
  std::deque<Invalidate> invalidates;
  uint64_t line_alloc_cycle = 0;
  int line_alloc_line = -1;

  void fault(const std::string& text) {
    if (faults.size() < 20) faults.push_back(text + " at cycle " + std::to_string(bench_.cycle()));
  }

  void broadcast(int slot, const Desc& desc) {
    versions_[slot].insert(desc.version);
    bcast_pending_ = true;
    bcast_slot_ = slot;
    bcast_desc_ = desc;
  }

  void reset(int cycles) {
    dut_->rst_n = 0;
    dut_->l1_id = kL1Id;
    dut_->enable = 0;
    dut_->sweep_valid = 0;
    dut_->inv_valid = 0;
    for (int i = 0; i < cycles; i++) bench_.tick();
    dut_->rst_n = 1;
  }

  // The reset is synchronous, so outputs are checked low from the first edge with rst_n low.
  // The inputs keep their values meanwhile.
  bool reset_quiet(int cycles) {
    bool quiet = true;
    dut_->rst_n = 0;
    dut_->l1_id = kL1Id;
    dut_->sweep_valid = 0;
    dut_->inv_valid = 0;
    bench_.settle();
    bench_.tick();
    for (int i = 0; i < cycles; i++) {
      bench_.settle();
      quiet = quiet && !dut_->s_tex_req_ready && !dut_->m_refill_valid && !dut_->m_req_valid &&
              !dut_->rob_push_valid && !dut_->line_alloc_valid && !dut_->miss_alloc_valid &&
              !dut_->stat_valid && !dut_->err_slot_disabled && !dut_->err_bad_format &&
              !dut_->init_done;
      bench_.tick();
    }
    dut_->rst_n = 1;
    enable_ = false;
    return quiet;
  }

  bool wait_accepted(uint64_t limit) {
    uint64_t start = bench_.cycle();
    while (!to_send.empty()) {
      step();
      if (bench_.cycle() - start > limit) {
        fault("watchdog");
        return false;
      }
    }
    return true;
  }

  bool idle() const {
    return to_send.empty() && expected_.empty() && fills_.empty() && rob_.empty() && invalidates.empty();
  }

  // a quad accepted in the clock of a broadcast still takes the old descriptor
  void step() {
    drive();
    bench_.settle();
    observe();
    if (dut_->bcast_valid) table[bcast_slot_] = bcast_desc_;
    if (!bench_.tick()) fault("assertion failed");
    enable_ = dut_->init_done;
  }

  bool run_until_idle(uint64_t limit) {
    uint64_t start = bench_.cycle();
    while (!idle()) {
      step();
      if (bench_.cycle() - start > limit || bench_.cycle() > kWatchdog) {
        fault("watchdog");
        return false;
      }
    }
    for (int i = 0; i < 20; i++) step();
    return true;
  }

  void run(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  void release_fills() {
    hold_fills = false;
    for (auto& fill : fills_) fill.due = std::max(fill.due, bench_.cycle());
  }

 private:
  void drive() {
    dut_->enable = enable_;

    // texture request
    if (!to_send.empty()) {
      const Quad& quad = to_send.front();
      dut_->s_tex_req_valid = 1;
      dut_->s_tex_req_slot = quad.slot;
      dut_->s_tex_req_lane_valid = quad.lane_valid;
      uint64_t x = 0, y = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        x |= uint64_t(quad.x[lane] & 0xFFFF) << (16 * lane);
        y |= uint64_t(quad.y[lane] & 0xFFFF) << (16 * lane);
      }
      dut_->s_tex_req_x = x;
      dut_->s_tex_req_y = y;
    } else {
      dut_->s_tex_req_valid = 0;
    }

    // descriptor table, an answer never leaves in the clock of a broadcast
    dut_->m_refill_ready = 1;
    dut_->bcast_valid = 0;
    if (bcast_pending_) {
      uint32_t words[4];
      table[bcast_slot_].pack(words);
      for (int i = 0; i < 4; i++) dut_->bcast_old_desc[i] = words[i];
      bcast_desc_.pack(words);
      dut_->bcast_valid = 1;
      dut_->bcast_slot = bcast_slot_;
      bcast_cycle = bench_.cycle();
      for (int i = 0; i < 4; i++) dut_->bcast_desc[i] = words[i];
      bcast_pending_ = false;
    }
    dut_->s_refill_rsp_valid = 0;
    if (!dut_->bcast_valid && !refill_answers_.empty() &&
        refill_answers_.front().first <= bench_.cycle()) {
      int slot = refill_answers_.front().second;
      refill_answers_.pop_front();
      uint32_t words[4];
      table[slot].pack(words);
      dut_->s_refill_rsp_valid = 1;
      dut_->s_refill_rsp_slot = slot;
      for (int i = 0; i < 4; i++) dut_->s_refill_rsp_desc[i] = words[i];
    }

    // crossbar
    dut_->m_req_ready = bench_.chance(request_ready) ? 1 : 0;
    dut_->epoch = 0;

    // scrubber
    dut_->sweep_valid = sweep_line >= 0;
    dut_->sweep_line = sweep_line >= 0 ? sweep_line : 0;
    dut_->inv_valid = 0;
    if (!invalidates.empty() && invalidates.front().at <= bench_.cycle()) {
      const Invalidate& inv = invalidates.front();
      dut_->inv_valid = 1;
      dut_->inv_line = inv.line;
      dut_->inv_slot = inv.slot;
      dut_->inv_version = inv.version;
      invalidates.pop_front();
    }

    // data unit: fills
    dut_->fill_done_valid = 0;
    if (!hold_fills) {
      auto due = std::find_if(fills_.begin(), fills_.end(),
                              [&](const Fill& fill) { return fill.due <= bench_.cycle(); });
      if (due != fills_.end()) {
        Fill fill = *due;
        fills_.erase(due);
        if (!miss_known_[fill.id]) fault("fill for an unknown miss id");
        int line = miss_line_[fill.id];
        int half = miss_half_[fill.id];
        state_[line][half] = fill.error ? kError : kValid;
        note(line, std::string(fill.error ? "error" : "fill") + " half " + std::to_string(half));
        content_[line][half] = fill.sector;
        miss_known_[fill.id] = false;
        dut_->fill_done_valid = 1;
        dut_->fill_done_id = fill.id;
        dut_->fill_done_line = line;
        dut_->fill_done_half = half;
        dut_->fill_done_error = fill.error;
      }
    }

    // data unit: retire the head once every lane is ready
    dut_->retire_valid = 0;
    if (!rob_.empty()) {
      const RobEntry& head = rob_.front();
      bool ready = true;
      for (int lane = 0; lane < kLanes; lane++) {
        bool referenced = (head.lane_valid >> lane & 1) && !(head.lane_error >> lane & 1);
        if (referenced && state_[head.line[lane]][head.half[lane]] == kInvalid) ready = false;
      }
      if (ready) retire_head();
    }

    dut_->rob_push_ready = (rob_.size() < rob_capacity && !bench_.chance(rob_stall)) ? 1 : 0;
  }

  void retire_head() {
    RobEntry head = rob_.front();
    rob_.pop_front();
    Expect expect = expected_.front();
    expected_.pop_front();
    unsigned referenced = head.lane_valid & ~head.lane_error;
    uint32_t lines = 0;
    for (int lane = 0; lane < kLanes; lane++) {
      if (!(referenced >> lane & 1)) continue;
      lines |= uint32_t(head.line[lane]) << (8 * lane);
      SectorState state = state_[head.line[lane]][head.half[lane]];
      if (state == kError) {
        error_lanes++;
      } else if (content_[head.line[lane]][head.half[lane]] != expect.lane[lane].sector) {
        char text[160];
        std::snprintf(text, sizeof text, "lane %d data from sector 0x%" PRIx64 ", expected 0x%" PRIx64,
                      lane, content_[head.line[lane]][head.half[lane]], expect.lane[lane].sector);
        fault(text);
      }
    }
    dut_->retire_valid = 1;
    dut_->retire_lane_valid = referenced;
    dut_->retire_lane_line = lines;
    retired++;
  }

  void observe() {
    if (dut_->s_tex_req_valid && dut_->s_tex_req_ready) {
      Expect expect;
      expect.quad = to_send.front();
      to_send.pop_front();
      expect.desc = table[expect.quad.slot];
      versions_[expect.quad.slot].insert(expect.desc.version);
      expect.error = !expect.desc.enable || (expect.desc.comp && expect.desc.texel != 2);
      std::set<uint64_t> sectors;
      for (int lane = 0; lane < kLanes; lane++) {
        expect.lane[lane] = reference_lane(expect.desc, expect.quad.x[lane], expect.quad.y[lane]);
        if (expect.quad.lane_valid >> lane & 1) sectors.insert(expect.lane[lane].sector);
      }
      expect.distinct = expect.error ? 0 : int(sectors.size());
      expected_.push_back(expect);
      if (accepted == 0) first_accept_cycle = bench_.cycle();
      last_accept_cycle = bench_.cycle();
      accept_cycles.push_back(bench_.cycle());
      accepted++;
    }

    if (dut_->m_refill_valid && dut_->m_refill_ready) {
      refills++;
      refill_answers_.push_back({bench_.cycle() + 4, int(dut_->m_refill_slot)});
    }

    if (dut_->miss_alloc_valid) {
      int id = dut_->miss_alloc_id;
      if (miss_known_[id]) fault("miss id reused while outstanding");
      miss_known_[id] = true;
      miss_line_[id] = dut_->miss_alloc_line;
      miss_half_[id] = dut_->miss_alloc_half;
      note(miss_line_[id], "miss half " + std::to_string(miss_half_[id]) + " id " + std::to_string(id));
      if (state_[miss_line_[id]][miss_half_[id]] != kInvalid) {
        fault("miss on a filled sector, line " + std::to_string(miss_line_[id]) + history_[miss_line_[id]]);
      }
    }

    if (dut_->line_alloc_valid) {
      int line = dut_->line_alloc_line;
      for (const RobEntry& entry : rob_) {
        for (int lane = 0; lane < kLanes; lane++) {
          bool referenced = (entry.lane_valid >> lane & 1) && !(entry.lane_error >> lane & 1);
          if (referenced && entry.line[lane] == line) fault("line reallocated while queued");
        }
      }
      for (int id = 0; id < 32; id++) {
        if (miss_known_[id] && miss_line_[id] == line) fault("line reallocated while pending");
      }
      state_[line][0] = state_[line][1] = kInvalid;
      note(line, "alloc");
      line_alloc_cycle = bench_.cycle();
      line_alloc_line = line;
    }

    if (dut_->m_req_valid && dut_->m_req_ready) check_request();

    if (dut_->sweep_rsp_valid) {
      sweep_answers.push_back({bench_.cycle(), bool(dut_->sweep_rsp_tag_valid), int(dut_->sweep_rsp_slot),
                               int(dut_->sweep_rsp_version)});
    }

    if (dut_->rob_push_valid && dut_->rob_push_ready) check_push();

    if (dut_->stat_valid) {
      stats.push_back({int(dut_->stat_hits), int(dut_->stat_misses), int(dut_->stat_ctx)});
    }
    slot_disabled_pulses += dut_->err_slot_disabled;
    bad_format_pulses += dut_->err_bad_format;
  }

  uint64_t field(int lsb, int width) {
    uint32_t value[2] = {0, 0};
    get_bits(dut_->m_req_data, lsb, width, value);
    return uint64_t(value[0]) | (uint64_t(value[1]) << 32);
  }

  void check_request() {
    requests++;
    uint64_t tile = field(kReqTile, 32) << 8;
    int line = int(field(kReqLine, 1));
    int half = int(field(kReqSector, 1));
    uint64_t sector = tile + line * 128 + half * 64;
    int slot = int(field(kReqSlot, 10));
    bool outdated = field(kReqOutdated, 1);
    outdated_requests += outdated;
    request_log.push_back({sector, int(field(kReqVersion, 8)), outdated, bench_.cycle()});
    if (field(kReqL1, 3) != kL1Id) fault("request L1 number");
    const Expect* match = nullptr;
    const Lane* lane_match = nullptr;
    for (const Expect& expect : expected_) {
      for (int lane = 0; lane < kLanes; lane++) {
        if ((expect.quad.lane_valid >> lane & 1) && expect.quad.slot == slot &&
            expect.lane[lane].sector == sector) {
          match = &expect;
          lane_match = &expect.lane[lane];
        }
      }
    }
    if (!match) {
      char text[96];
      std::snprintf(text, sizeof text, "request for sector 0x%" PRIx64 " of no queued lane", sector);
      fault(text);
    } else {
      const Desc& d = match->desc;
      if (match->error) fault("request for a lane with a descriptor error");
      // a quad accepted before a commit is acknowledged may use either descriptor
      if (!versions_[slot].count(int(field(kReqVersion, 8)))) fault("request version");
      if (field(kReqCtx, 3) != uint64_t(d.ctx)) fault("request context");
      if (field(kReqComp, 1) != uint64_t(d.comp)) fault("request compression");
      if (field(kReqClear, 32) != d.clear) fault("request clear value");
      if (field(kReqMeta, 40) != lane_match->meta) fault("request metadata address");
      if (field(kReqNibble, 1) != uint64_t(lane_match->nibble)) fault("request metadata nibble");
    }
    // the fill carries its own sector address as data
    Fill fill;
    fill.id = int(field(kReqMissId, 5));
    fill.sector = sector;
    fill.error = bench_.chance(fill_error) || error_sectors.count(sector);
    error_sectors.erase(sector);
    fill.due = bench_.cycle() + fill_delay_min + bench_.below(fill_delay_max - fill_delay_min + 1);
    fills_.push_back(fill);
  }

  void check_push() {
    size_t index = rob_.size();
    if (index >= expected_.size()) {
      fault("push without an accepted quad");
      return;
    }
    const Expect& expect = expected_[index];
    RobEntry entry;
    entry.lane_valid = dut_->rob_push_lane_valid;
    entry.lane_error = dut_->rob_push_lane_error;
    for (int lane = 0; lane < kLanes; lane++) {
      entry.line[lane] = (dut_->rob_push_lane_line >> (8 * lane)) & 0xFF;
      entry.half[lane] = (dut_->rob_push_lane_half >> lane) & 1;
    }
    if (entry.lane_valid != expect.quad.lane_valid) fault("push lane_valid");
    if (entry.lane_error != (expect.error ? expect.quad.lane_valid : 0u)) fault("push lane_error");
    for (int lane = 0; lane < kLanes; lane++) {
      bool referenced = (entry.lane_valid >> lane & 1) && !(entry.lane_error >> lane & 1);
      if (!referenced) continue;
      if (entry.half[lane] != expect.lane[lane].half) fault("push sector half");
      if ((entry.line[lane] >> 6) != expect.lane[lane].bank) fault("push bank");
    }
    rob_.push_back(entry);
    pushes.push_back(entry);
    push_cycles.push_back(bench_.cycle());
  }

  void note(int line, const std::string& text) {
    history_[line] += "; " + std::to_string(bench_.cycle()) + " " + text;
    if (history_[line].size() > 400) history_[line].erase(0, history_[line].size() - 400);
  }

  Bench& bench_;
  Vdut* dut_;
  std::string history_[256];
  bool enable_ = false;
  bool bcast_pending_ = false;
  int bcast_slot_ = 0;
  Desc bcast_desc_;
  std::deque<std::pair<uint64_t, int>> refill_answers_;
  std::map<int, std::set<int>> versions_;
  std::deque<Expect> expected_;
  std::deque<RobEntry> rob_;
  std::vector<Fill> fills_;
  SectorState state_[256][2];
  uint64_t content_[256][2] = {};
  bool miss_known_[32] = {};
  int miss_line_[32] = {};
  int miss_half_[32] = {};
};

Quad make_quad(int slot, int x0, int y0, int x1, int y1, int x2, int y2, int x3, int y3) {
  Quad quad;
  quad.slot = slot;
  quad.x[0] = x0, quad.y[0] = y0, quad.x[1] = x1, quad.y[1] = y1;
  quad.x[2] = x2, quad.y[2] = y2, quad.x[3] = x3, quad.y[3] = y3;
  return quad;
}

Quad footprint(int slot, int x, int y) { return make_quad(slot, x, y, x + 1, y, x, y + 1, x + 1, y + 1); }

std::string counts(const char* what, uint64_t seen, uint64_t expected) {
  return std::string(what) + " " + std::to_string(seen) + ", expected " + std::to_string(expected);
}

void record_faults(Tally& tally, const std::string& name, Env& env, bool extra_ok,
                   const std::string& detail) {
  bool ok = env.faults.empty() && extra_ok;
  std::string text = detail;
  for (const std::string& fault : env.faults) text += "; " + fault;
  tally.record(name, ok, text);
  env.faults.clear();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  uint32_t seed = argc > 1 && argv[1][0] != '+' ? uint32_t(std::strtoul(argv[1], nullptr, 0)) : 11;
  Bench bench(seed);
  Tally tally;
  Env env(bench);
  std::printf("seed %u\n", seed);

  Desc surface;
  surface.base = 0x12345000;
  surface.pitch = 4;
  surface.texel = 2;
  surface.meta = 0x40000000;
  surface.ctx = 3;
  surface.clear = 0xA5A5F00D;
  surface.version = 7;
  env.table[1] = surface;

  env.reset(5);
  env.run(4);

  // a quad in one sector takes one lookup and one miss, then hits
  {
    env.stats.clear();
    uint64_t before = env.requests;
    env.to_send.push_back(make_quad(1, 0, 0, 1, 1, 2, 2, 3, 3));
    env.run_until_idle(2000);
    uint64_t first = env.requests - before;
    env.to_send.push_back(make_quad(1, 3, 0, 2, 1, 1, 2, 0, 3));
    env.run_until_idle(2000);
    uint64_t second = env.requests - before - first;
    bool ok = first == 1 && second == 0 && env.stats.size() == 2 && env.stats[0].misses == 1 &&
              env.stats[0].hits == 0 && env.stats[1].hits == 1 && env.stats[1].misses == 0 &&
              env.stats[1].ctx == 3 && env.refills == 1;
    record_faults(tally, "merge_one_sector", env, ok,
                  counts("requests", first, 1) + ", " + counts("then", second, 0));
  }

  // a 2x2 footprint over four sectors of two lines in two banks
  {
    env.stats.clear();
    uint64_t before = env.requests;
    env.to_send.push_back(footprint(1, 35, 11));
    env.run_until_idle(2000);
    env.to_send.push_back(footprint(1, 35, 11));
    env.run_until_idle(2000);
    bool ok = env.requests - before == 4 && env.stats.size() == 2 && env.stats[0].misses == 4 &&
              env.stats[1].hits == 4 && env.stats[1].misses == 0;
    record_faults(tally, "footprint_four_sectors", env, ok,
                  counts("requests", env.requests - before, 4));
  }

  // addresses for every texel size, pitch and a wrapping base
  {
    int slot = 10;
    int quads = 0;
    for (int texel = 0; texel < 4; texel++) {
      for (uint32_t pitch : {1u, 3u, 64u, 65535u}) {
        Desc d = surface;
        d.texel = texel;
        d.pitch = pitch;
        d.base = texel == 3 ? 0xFFFFFF0000ull : 0x0000200000ull * (texel + 1);
        d.meta = 0x8000000000ull + 0x1000ull * pitch;
        d.version = texel * 16 + int(pitch & 15);
        env.table[slot] = d;
        for (int i = 0; i < 6; i++) {
          Quad quad;
          quad.slot = slot;
          quad.lane_valid = 1 + bench.below(15);
          for (int lane = 0; lane < kLanes; lane++) {
            quad.x[lane] = int(bench.below(65536));
            quad.y[lane] = int(bench.below(65536));
          }
          env.to_send.push_back(quad);
          quads++;
        }
        slot++;
      }
    }
    env.stats.clear();
    env.run_until_idle(20000);
    bool ok = env.stats.size() == size_t(quads);
    record_faults(tally, "address_generation", env, ok, counts("reports", env.stats.size(), quads));
  }

  // hit under miss: the second quad waits for the fill the first one requested
  {
    env.stats.clear();
    uint64_t before = env.requests;
    env.to_send.push_back(footprint(1, 40, 40));
    env.to_send.push_back(footprint(1, 40, 40));
    env.run_until_idle(2000);
    bool ok = env.requests - before == 1 && env.stats.size() == 2 && env.stats[0].misses == 1 &&
              env.stats[1].hits == 1 && env.stats[1].misses == 0;
    record_faults(tally, "hit_under_miss", env, ok, counts("requests", env.requests - before, 1));
  }

  // throughput on warm footprints, one per bank pair
  {
    std::vector<Quad> warm;
    for (int i = 0; i < 8; i++) warm.push_back(footprint(1, 100 + 8 * i + 3, 203));
    for (const Quad& quad : warm) env.to_send.push_back(quad);
    env.run_until_idle(4000);
    uint64_t before = env.requests;
    uint64_t accepted = env.accepted;
    const int count = 2000;
    for (int i = 0; i < count; i++) env.to_send.push_back(warm[i % warm.size()]);
    uint64_t start = bench.cycle();
    env.run_until_idle(20000);
    double rate = double(env.accepted - accepted) / double(env.last_accept_cycle - start + 1);
    // every hit is pushed exactly 9 clocks after acceptance
    uint64_t late = 0;
    uint64_t other_delay = 9;
    for (uint64_t quad = accepted; quad < env.accepted; quad++) {
      uint64_t delay = env.push_cycles[quad] - env.accept_cycles[quad];
      if (delay == 9) continue;
      late++;
      other_delay = delay;
    }
    std::printf("all-hit rate %.4f quads per clock over %d quads, %" PRIu64 " pushed other than 9 clocks after acceptance\n",
                rate, count, late);
    bool ok = env.requests == before && rate >= 0.95 && late == 0;
    record_faults(tally, "all_hit_throughput", env, ok,
                  "rate " + std::to_string(rate) + " quads per clock, " + std::to_string(late) +
                      " pushes not at acceptance plus 9, the last of them after " + std::to_string(other_delay));
  }

  // two lines of one bank take two clocks
  {
    Quad conflict = make_quad(1, 0, 16, 64, 16, 1, 16, 65, 16);
    env.to_send.push_back(conflict);
    env.run_until_idle(2000);
    uint64_t accepted = env.accepted;
    uint64_t start = bench.cycle();
    const int count = 400;
    for (int i = 0; i < count; i++) env.to_send.push_back(conflict);
    env.run_until_idle(20000);
    double rate = double(env.accepted - accepted) / double(env.last_accept_cycle - start + 1);
    std::printf("bank-conflict rate %.4f quads per clock over %d quads\n", rate, count);
    bool ok = rate > 0.45 && rate < 0.55;
    record_faults(tally, "bank_conflict_rate", env, ok,
                  "rate " + std::to_string(rate) + " quads per clock");
  }

  // reorder queue full: the unit stops pushing and backs up to the port
  {
    env.rob_capacity = 0;
    for (int i = 0; i < 40; i++) env.to_send.push_back(footprint(1, 3, 3));
    env.run(200);
    bool backed_up = !env.to_send.empty();
    uint64_t accepted = env.accepted;
    env.run(50);
    bool stopped = env.accepted == accepted;
    env.rob_capacity = 64;
    env.run_until_idle(4000);
    record_faults(tally, "queue_full_stall", env, backed_up && stopped,
                  "port did not back up while the queue was full");
  }

  // 32 misses fill the miss table, the 33rd waits for a fill
  {
    env.hold_fills = true;
    uint64_t before = env.requests;
    for (int i = 0; i < 10; i++) env.to_send.push_back(footprint(1, 1000 + 8 * i + 3, 1003));
    env.run(600);
    uint64_t held = env.requests - before;
    env.release_fills();
    env.run_until_idle(6000);
    bool ok = held == 32 && env.requests - before == 40;
    record_faults(tally, "miss_table_full", env, ok,
                  counts("requests while held", held, 32) + ", " +
                      counts("total", env.requests - before, 40));
  }

  // descriptor errors answer every lane with an error and send nothing
  {
    Desc disabled = surface;
    disabled.enable = false;
    env.table[30] = disabled;
    Desc bad = surface;
    bad.comp = true;
    bad.texel = 1;
    env.table[31] = bad;
    Desc compressed = surface;
    compressed.comp = true;
    compressed.base = 0x7700000;
    env.table[32] = compressed;
    env.stats.clear();
    uint64_t before = env.requests;
    uint64_t error_lanes = env.error_lanes;
    env.to_send.push_back(footprint(30, 5, 5));
    env.to_send.push_back(footprint(31, 5, 5));
    env.to_send.push_back(footprint(32, 5, 5));
    env.run_until_idle(4000);
    bool ok = env.requests - before == 1 && env.slot_disabled_pulses == 1 &&
              env.bad_format_pulses == 1 && env.stats.size() == 3 && env.stats[0].hits == 0 &&
              env.stats[0].misses == 0 && env.stats[1].misses == 0 && env.stats[2].misses == 1;
    record_faults(tally, "descriptor_errors", env, ok,
                  counts("requests", env.requests - before, 1) + ", " +
                      counts("disabled pulses", env.slot_disabled_pulses, 1) + ", " +
                      counts("format pulses", env.bad_format_pulses, 1) + ", error lanes " +
                      std::to_string(env.error_lanes - error_lanes));
  }

  // a commit during the pipeline makes the quad outdated, its lines stay private
  {
    env.stats.clear();
    uint64_t before = env.requests;
    uint64_t outdated = env.outdated_requests;
    env.to_send.push_back(footprint(1, 300, 300));
    env.wait_accepted(2000);
    env.step();
    env.broadcast(1, surface);
    env.run_until_idle(2000);
    uint64_t first = env.requests - before;
    uint64_t first_outdated = env.outdated_requests - outdated;
    env.to_send.push_back(footprint(1, 300, 300));
    env.run_until_idle(2000);
    uint64_t second = env.requests - before - first;
    env.to_send.push_back(footprint(1, 300, 300));
    env.run_until_idle(2000);
    uint64_t third = env.requests - before - first - second;
    bool ok = first == 1 && first_outdated == 1 && second == 1 &&
              env.outdated_requests - outdated == 1 && third == 0 && env.stats.size() == 3 &&
              env.stats[0].misses == 0 && env.stats[0].hits == 0 && env.stats[1].misses == 1 &&
              env.stats[2].hits == 1;
    record_faults(tally, "outdated_private_lines", env, ok,
                  counts("outdated requests", first_outdated, 1) + ", " +
                      counts("refetch", second, 1) + ", " + counts("then", third, 0));
  }

  // A version commit swept over the pipeline. A quad that took the old descriptor and was not
  // outdated must have been looked up before the clock in which the broadcast is applied, and
  // its request leaves two clocks after the lookup.
  {
    int old_outdated = 0;
    int old_shared = 0;
    int took_new = 0;
    bool ordered = true;
    std::string detail;
    for (int delay = -1; delay < 12; delay++) {
      Desc d = env.table[1];
      int old_version = d.version;
      size_t logged = env.request_log.size();
      d.version = (old_version + 1) & 0xFF;
      // a quad offered from the clock after the broadcast is accepted no earlier than the apply
      if (delay < 0) {
        env.broadcast(1, d);
        env.run(1);
      }
      env.to_send.push_back(footprint(1, 640 + 40 * delay, 600));
      env.wait_accepted(2000);
      env.run(std::max(delay, 0));
      if (delay >= 0) env.broadcast(1, d);
      env.run_until_idle(2000);
      if (env.request_log.size() != logged + 1) {
        ordered = false;
        detail = "delay " + std::to_string(delay) + " sent " +
                 std::to_string(env.request_log.size() - logged) + " requests";
        continue;
      }
      const Request& request = env.request_log.back();
      if (request.version != old_version) {
        took_new++;
        if (request.outdated) ordered = false, detail = "new descriptor marked outdated";
      } else if (request.outdated) {
        old_outdated++;
      } else {
        old_shared++;
        if (request.cycle > env.bcast_cycle + 5) {
          ordered = false;
          detail = "old line created late at delay " + std::to_string(delay);
        }
      }
    }
    bool ok = ordered && old_outdated > 0 && old_shared > 0 && took_new > 0;
    record_faults(tally, "commit_sweep", env, ok,
                  detail + " outdated " + std::to_string(old_outdated) + ", shared " +
                      std::to_string(old_shared) + ", new " + std::to_string(took_new));
  }

  // a fill error fails the waiting lane and the next lookup fetches again
  {
    Desc d = surface;
    Lane lane = reference_lane(d, 500, 500);
    env.error_sectors.insert(lane.sector);
    uint64_t before = env.requests;
    uint64_t error_lanes = env.error_lanes;
    env.to_send.push_back(make_quad(1, 500, 500, 500, 500, 500, 500, 500, 500));
    env.run_until_idle(2000);
    env.to_send.push_back(make_quad(1, 500, 500, 500, 500, 500, 500, 500, 500));
    env.run_until_idle(2000);
    bool ok = env.requests - before == 2 && env.error_lanes - error_lanes == 4;
    record_faults(tally, "fill_error_refetch", env, ok,
                  counts("requests", env.requests - before, 2) + ", " +
                      counts("error lanes", env.error_lanes - error_lanes, 4));
  }

  // descriptor cache replacement over more slots than entries
  {
    uint64_t refills = env.refills;
    for (int slot = 100; slot < 120; slot++) {
      Desc d = surface;
      d.base = 0x100000000ull + uint64_t(slot) * 0x100000;
      d.version = slot & 0xFF;
      env.table[slot] = d;
      env.to_send.push_back(footprint(slot, 7, 7));
    }
    env.run_until_idle(8000);
    bool ok = env.refills - refills == 20;
    record_faults(tally, "descriptor_refill", env, ok, counts("refills", env.refills - refills, 20));
  }

  // random traffic with backpressure and fill errors
  {
    env.request_ready = 0.7;
    env.rob_stall = 0.3;
    env.fill_error = 0.02;
    env.fill_delay_min = 5;
    env.fill_delay_max = 200;
    for (int i = 0; i < 3000; i++) {
      int slot = 100 + int(bench.below(6));
      int x = int(bench.below(96));
      int y = int(bench.below(96));
      Quad quad = bench.chance(0.5) ? footprint(slot, x, y)
                                    : make_quad(slot, x, y, int(bench.below(96)), y,
                                                int(bench.below(96)), int(bench.below(96)), x, y + 5);
      quad.lane_valid = bench.chance(0.9) ? 0xF : bench.below(16);
      env.to_send.push_back(quad);
      if (i % 500 == 250) {
        int bumped = 100 + int(bench.below(6));
        Desc d = env.table[bumped];
        d.version = (d.version + 1) & 0xFF;
        env.broadcast(bumped, d);
      }
    }
    env.stats.clear();
    bool idle = env.run_until_idle(200000);
    record_faults(tally, "random_traffic", env, idle && env.stats.size() == 3000,
                  counts("reports", env.stats.size(), 3000));
  }

  // reset in mid-traffic, then a quad offered from the first clock after reset
  {
    for (int i = 0; i < 200; i++) env.to_send.push_back(footprint(100 + i % 6, 3 * i % 90, i % 80));
    env.run(300);
    Env fresh(bench);
    fresh.table = env.table;
    bool quiet = fresh.reset_quiet(4);
    fresh.to_send.push_back(footprint(101, 20, 20));
    for (int i = 0; i < 100; i++) fresh.to_send.push_back(footprint(100 + i % 6, 5 * i % 90, i % 70));
    bool idle = fresh.run_until_idle(20000);
    bool ok = quiet && idle && fresh.stats.size() == 101 && fresh.stats[0].misses == 1 &&
              fresh.refills >= 6;
    record_faults(tally, "reset_in_traffic", fresh, ok,
                  std::string(quiet ? "" : "outputs active in reset, ") +
                      counts("reports", fresh.stats.size(), 101));
  }

  // scrubber reads and invalidates, on a unit fresh from reset
  Env scrub(bench);
  scrub.table = env.table;
  Desc swept = surface;
  swept.base = 0x3300000;
  swept.version = 9;
  scrub.table[2] = swept;
  scrub.reset(5);
  scrub.run(4);

  auto single = [&](int x, int y) { return make_quad(2, x, y, x, y, x, y, x, y); };
  auto settle = [&](const Quad& quad) {
    scrub.to_send.push_back(quad);
    scrub.run_until_idle(4000);
    return scrub.pushes.back().line[0];
  };
  auto sweep_once = [&](int line) {
    scrub.sweep_answers.clear();
    scrub.sweep_line = line;
    scrub.step();
    scrub.sweep_line = -1;
    scrub.step();
    return scrub.sweep_answers.empty() ? SweepAnswer{} : scrub.sweep_answers.back();
  };

  // answers of invalid, valid, invalidated and just allocated lines
  {
    bool reset_clear = true;
    scrub.sweep_answers.clear();
    for (int line = 0; line < 256; line++) {
      scrub.sweep_line = line;
      scrub.step();
    }
    scrub.sweep_line = -1;
    scrub.step();
    for (const SweepAnswer& answer : scrub.sweep_answers) reset_clear = reset_clear && !answer.valid;
    reset_clear = reset_clear && scrub.sweep_answers.size() == 256;

    int line = settle(single(40, 8));
    SweepAnswer resident = sweep_once(line);
    bool resident_ok = resident.valid && resident.slot == 2 && resident.version == 9;

    scrub.invalidates.push_back({bench.cycle(), line, 2, 9});
    scrub.run(3);
    SweepAnswer cleared = sweep_once(line);
    bool cleared_ok = !cleared.valid && cleared.slot == 2 && cleared.version == 9;

    // the line is allocated again while it is read every clock
    scrub.sweep_answers.clear();
    scrub.sweep_line = line;
    scrub.to_send.push_back(single(40, 8));
    scrub.run_until_idle(4000);
    scrub.sweep_line = -1;
    scrub.step();
    bool allocated_ok = scrub.line_alloc_line == line;
    int before = 0;
    int after = 0;
    for (const SweepAnswer& answer : scrub.sweep_answers) {
      bool expect_valid = answer.cycle >= scrub.line_alloc_cycle + 1;
      allocated_ok = allocated_ok && answer.valid == expect_valid &&
                     (!answer.valid || (answer.slot == 2 && answer.version == 9));
      (expect_valid ? after : before)++;
    }
    allocated_ok = allocated_ok && before > 0 && after > 0;
    record_faults(tally, "sweep_answers", scrub, reset_clear && resident_ok && cleared_ok && allocated_ok,
                  std::string(reset_clear ? "" : "valid line after reset, ") + (resident_ok ? "" : "resident line, ") +
                      (cleared_ok ? "" : "invalidated line, ") + (allocated_ok ? "" : "allocated line"));
  }

  // an invalidate naming another version or slot keeps the line
  {
    int line = settle(single(72, 8));
    uint64_t before = scrub.requests;
    scrub.invalidates.push_back({bench.cycle(), line, 2, 10});
    scrub.invalidates.push_back({bench.cycle() + 1, line, 3, 9});
    scrub.run(4);
    SweepAnswer kept = sweep_once(line);
    scrub.to_send.push_back(single(72, 8));
    scrub.run_until_idle(4000);
    bool ok = kept.valid && scrub.requests == before;
    record_faults(tally, "invalidate_wrong_version", scrub, ok,
                  counts("requests after the invalidates", scrub.requests - before, 0));
  }

  // An invalidate 0 to 14 clocks after a quad that hits the line is offered. Whether the quad
  // hits or fetches again, it and a second quad send one request between them.
  {
    int hit_first = 0;
    int missed_first = 0;
    bool ok = true;
    std::string detail;
    for (int offset = 0; offset < 15; offset++) {
      Quad quad = single(8 * offset + 3, 40);
      int line = settle(quad);
      uint64_t before = scrub.requests;
      scrub.invalidates.push_back({bench.cycle() + uint64_t(offset), line, 2, 9});
      scrub.to_send.push_back(quad);
      scrub.run_until_idle(4000);
      uint64_t first = scrub.requests - before;
      scrub.to_send.push_back(quad);
      scrub.run_until_idle(4000);
      (first == 0 ? hit_first : missed_first)++;
      if (scrub.requests - before != 1) {
        ok = false;
        detail = "offset " + std::to_string(offset) + " sent " + std::to_string(scrub.requests - before);
      }
    }
    ok = ok && hit_first > 0 && missed_first > 0;
    record_faults(tally, "invalidate_racing_hit", scrub, ok,
                  detail + " hit first " + std::to_string(hit_first) + ", missed first " +
                      std::to_string(missed_first));
  }

  // An invalidate from 3 clocks before the line is allocated again to after its fill. The line
  // is cleared only when the invalidate is applied after the allocation, and the waiting lane
  // still takes the filled data.
  {
    scrub.fill_delay_min = 20;
    scrub.fill_delay_max = 20;
    int cleared = 0;
    int kept = 0;
    bool ok = true;
    std::string detail;
    uint64_t error_lanes = scrub.error_lanes;
    for (int offset = 0; offset < 36; offset++) {
      Quad quad = single(8 * (offset % 12) + 5, 64 + 8 * (offset / 12));
      int line = settle(quad);
      scrub.invalidates.push_back({bench.cycle(), line, 2, 9});
      scrub.run(4);
      uint64_t start = bench.cycle();
      scrub.invalidates.push_back({start + uint64_t(offset), line, 2, 9});
      scrub.to_send.push_back(quad);
      scrub.run_until_idle(4000);
      bool expect_cleared = start + uint64_t(offset) + 1 >= scrub.line_alloc_cycle;
      int allocated = scrub.line_alloc_line;
      uint64_t before = scrub.requests;
      scrub.to_send.push_back(quad);
      scrub.run_until_idle(4000);
      bool refetched = scrub.requests - before == 1;
      (expect_cleared ? cleared : kept)++;
      if (allocated != line || refetched != expect_cleared) {
        ok = false;
        detail = "offset " + std::to_string(offset) + (refetched ? " refetched" : " kept") + " the line";
      }
    }
    ok = ok && cleared > 0 && kept > 0 && scrub.error_lanes == error_lanes;
    record_faults(tally, "invalidate_racing_fill", scrub, ok,
                  detail + " cleared " + std::to_string(cleared) + ", kept " + std::to_string(kept));
  }

  // random traffic while the stand-in reads lines at random and invalidates half of the
  // valid ones it reads, including lines in use and lines with a sector pending
  {
    scrub.fill_delay_min = 5;
    scrub.fill_delay_max = 120;
    scrub.request_ready = 0.7;
    scrub.rob_stall = 0.3;
    scrub.stats.clear();
    for (int i = 0; i < 1500; i++) {
      int slot = 100 + int(bench.below(6));
      int x = int(bench.below(64));
      int y = int(bench.below(64));
      scrub.to_send.push_back(bench.chance(0.5) ? footprint(slot, x, y)
                                                : make_quad(slot, x, y, int(bench.below(64)), y, x, y + 9, x + 17, y));
    }
    uint64_t invalidated = 0;
    uint64_t start = bench.cycle();
    std::map<uint64_t, int> read_at;
    while (!scrub.idle() && bench.cycle() - start < 100000) {
      if (!scrub.sweep_answers.empty()) {
        const SweepAnswer& answer = scrub.sweep_answers.back();
        if (answer.cycle + 1 == bench.cycle() && answer.valid && bench.chance(0.5)) {
          scrub.invalidates.push_back({bench.cycle(), read_at[answer.cycle - 1], answer.slot, answer.version});
          invalidated++;
        }
      }
      scrub.sweep_line = int(bench.below(256));
      read_at[bench.cycle()] = scrub.sweep_line;
      scrub.step();
    }
    scrub.sweep_line = -1;
    bool idle = scrub.run_until_idle(20000);
    std::printf("random invalidates: %" PRIu64 " sent\n", invalidated);
    record_faults(tally, "invalidate_random_traffic", scrub, idle && scrub.stats.size() == 1500 && invalidated > 100,
                  counts("reports", scrub.stats.size(), 1500));
  }

  return tally.finish();
}
