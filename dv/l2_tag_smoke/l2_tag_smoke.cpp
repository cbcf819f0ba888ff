#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <vector>

#include "../common/harness.h"
#include "../common/packets.h"

namespace {

constexpr int kSets = 128;
constexpr int kWays = 16;
constexpr int kCtx = 8;
constexpr int kSlots = 1024;
constexpr uint64_t kWatchdog = 2000000;

enum PartMode { kShared = 0, kPartitioned = 1, kStereo = 2 };

using wide_port::field;
using wide_port::set_field;
using namespace packet;

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// line contents as 32 words, a function of address, slot and version
uint32_t line_word(uint64_t line_addr, int slot, int version, int word) {
  return uint32_t(mix((line_addr << 20) ^ (uint64_t(slot) << 8) ^ version ^ (uint64_t(word) << 56)));
}

// set index from the unit manual: XOR of the 7-bit groups of the line address
int set_of(uint64_t line_addr) {
  return int((line_addr ^ (line_addr >> 7) ^ (line_addr >> 14) ^ (line_addr >> 21) ^ (line_addr >> 28)) & 0x7f);
}

// a line of the given set: the upper 26 bits are free, the low 7 bits follow
uint64_t line_in_set(int set, uint64_t upper) {
  upper ^= upper << 17;
  uint64_t probe = (upper & ((1ull << 26) - 1)) << 7;
  return probe | (uint64_t(set) ^ uint64_t(set_of(probe)));
}

struct Req {
  int l1 = 0;
  int miss_id = 0;
  int slot = 0;
  int version = 0;
  int ctx = 0;
  uint64_t line_addr = 0;
  int sector = 0;
  bool outdated = false;
  uint64_t at = 0;
};

struct Inst {
  int entry = 0;
  int slot = 0;
  int version = 0;
  int ctx = 0;
  uint64_t line_addr = 0;
  uint64_t at = 0;
};

struct Sweep {
  int set = 0;
  int way = 0;
  uint64_t at = 0;
};

struct ShadowChange {
  uint64_t at;
  int slot;
  int version;
};

struct ExpFill {
  int l1;
  int miss_id;
  uint64_t line_addr;
  int slot;
  int version;
  int sector;
};

struct ExpMiss {
  Req req;
  bool outdated;
};

// sequential reference of the tag rules
struct Model {
  struct Way {
    bool valid = false;
    bool stale = false;
    int rrpv = 0;
    uint64_t line_addr = 0;
    int slot = 0;
    int version = 0;
  };
  std::vector<std::vector<Way>> sets;
  std::vector<int> shadow;
  int part_mode = kShared;
  int stereo_a = 0;
  int stereo_b = 0;
  uint16_t way_mask[kCtx];

  void reset() {
    sets.assign(kSets, std::vector<Way>(kWays));
    shadow.assign(kSlots, 0);
  }

  uint16_t mask(int ctx) const {
    if (part_mode == kPartitioned) return way_mask[ctx];
    if (part_mode == kStereo) {
      if (ctx == stereo_a || ctx == stereo_b) return way_mask[stereo_a] | way_mask[stereo_b];
      return way_mask[ctx];
    }
    return 0xffff;
  }

  void mark_stale(std::vector<Way>& set, uint64_t line_addr, int slot) {
    for (auto& way : set) {
      if (way.valid && way.line_addr == line_addr && way.slot == slot && way.version != shadow[slot]) {
        way.stale = true;
      }
    }
  }

  int find(const std::vector<Way>& set, uint64_t line_addr, int slot, int version) const {
    for (int w = 0; w < kWays; ++w) {
      const Way& way = set[w];
      if (way.valid && way.line_addr == line_addr && way.slot == slot && way.version == version) return w;
    }
    return -1;
  }

  // returns the hit way or -1
  int lookup(const Req& req) {
    auto& set = sets[set_of(req.line_addr)];
    int way = find(set, req.line_addr, req.slot, req.version);
    mark_stale(set, req.line_addr, req.slot);
    if (req.outdated) way = -1;
    if (way >= 0) set[way].rrpv = 0;
    return way;
  }

  // a sweep step clears a valid way whose version is not the shadow of its slot
  bool sweep(int set, int way) {
    Way& line = sets[set][way];
    if (!line.valid || line.version == shadow[line.slot]) return false;
    line.valid = false;
    line.stale = false;
    line.rrpv = 0;
    return true;
  }

  // returns the written way, -1 when skipped, -2 when refused
  int install(const Inst& inst) {
    auto& set = sets[set_of(inst.line_addr)];
    mark_stale(set, inst.line_addr, inst.slot);
    if (find(set, inst.line_addr, inst.slot, inst.version) >= 0) return -1;
    uint16_t m = mask(inst.ctx);
    if (inst.version != shadow[inst.slot] || m == 0) return -2;
    int victim = -1;
    for (int w = 0; w < kWays && victim < 0; ++w)
      if ((m >> w & 1) && !set[w].valid) victim = w;
    for (int w = 0; w < kWays && victim < 0; ++w)
      if ((m >> w & 1) && set[w].stale) victim = w;
    while (victim < 0) {
      for (int w = 0; w < kWays && victim < 0; ++w)
        if ((m >> w & 1) && set[w].rrpv == 3) victim = w;
      if (victim < 0)
        for (int w = 0; w < kWays; ++w)
          if (m >> w & 1) set[w].rrpv++;
    }
    Way& way = set[victim];
    way.valid = true;
    way.stale = false;
    way.rrpv = 2;
    way.line_addr = inst.line_addr;
    way.slot = inst.slot;
    way.version = inst.version;
    return victim;
  }
};

struct Smoke {
  Bench bench{20261220};
  Vdut* top = bench.dut();
  Model model;
  std::mt19937_64 rng{20261220};
  uint64_t cycle = 0;
  int passed = 0;
  int failed = 0;

  std::deque<Req> req_q;
  std::deque<Req> retry_q;
  std::deque<Inst> inst_q;
  std::deque<Sweep> sweep_q;
  std::vector<ShadowChange> shadow_plan;
  int sweeps_taken = 0;
  int sweeps_cleared = 0;
  std::deque<ExpFill> exp_fill;
  std::deque<ExpMiss> exp_miss;
  std::deque<int> exp_done;
  std::vector<int> install_results;
  std::vector<char> observed;

  bool auto_install = true;
  int install_delay = 0;
  int fill_ready_percent = 100;
  bool retry_misses = false;
  int next_entry = 0;
  int stat_hits = 0;
  int stat_misses = 0;
  int exp_stat_hits = 0;
  int exp_stat_misses = 0;
  int bcast_at_slot = -1;
  int bcast_at_version = 0;
  uint64_t bcast_at = ~0ull;

  Smoke() {
    for (auto& m : model.way_mask) m = 0xffff;
    model.reset();
  }

  void check(bool ok, const char* what) {
    if (ok) {
      ++passed;
    } else {
      ++failed;
      if (failed < 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle, what);
    }
  }

  void apply_cfg() {
    top->cfg_part_mode = model.part_mode;
    top->cfg_stereo_a = model.stereo_a;
    top->cfg_stereo_b = model.stereo_b;
    for (int c = 0; c < kCtx; ++c) set_field(top->cfg_way_mask, c * 16, 16, model.way_mask[c]);
  }

  void drive_req(VlWide<5>& data, const Req& r) {
    for (int i = 0; i < 5; ++i) data[i] = 0;
    pack(data, kReqL1, r.l1);
    pack(data, kReqMissId, r.miss_id);
    pack(data, kReqSlot, r.slot);
    pack(data, kReqVersion, r.version);
    pack(data, kReqCtx, r.ctx);
    pack(data, kReqClear, 0x5a5a5a5a);
    pack(data, kReqTile, r.line_addr >> 1);
    pack(data, kReqLine, r.line_addr & 1);
    pack(data, kReqSector, r.sector);
    pack(data, kReqOutdated, r.outdated);
  }

  void on_lookup(const Req& r, bool first) {
    int way = model.lookup(r);
    bool outdated = r.outdated || r.version != model.shadow[r.slot];
    if (way >= 0) {
      exp_fill.push_back({r.l1, r.miss_id, r.line_addr, r.slot, r.version, r.sector});
    } else {
      exp_miss.push_back({r, outdated});
    }
    if (first) {
      if (way >= 0) ++exp_stat_hits;
      else ++exp_stat_misses;
    }
  }

  void on_install(const Inst& in) {
    install_results.push_back(model.install(in));
    exp_done.push_back(in.entry);
  }

  bool sweep_waited = false;

  void tick() {
    uint64_t now = cycle;
    bool inst_valid = !inst_q.empty() && inst_q.front().at <= now;
    bool retry_valid = !retry_q.empty() && retry_q.front().at <= now;
    bool req_valid = !req_q.empty() && req_q.front().at <= now;
    bool sweep_valid = !sweep_q.empty() && sweep_q.front().at <= now;
    top->sweep_valid = sweep_valid;
    top->sweep_index = sweep_valid ? uint32_t(sweep_q.front().set | sweep_q.front().way << 7) : 0;
    top->s_inst_valid = inst_valid;
    if (inst_valid) {
      const Inst& in = inst_q.front();
      top->s_inst_entry = in.entry;
      top->s_inst_slot = in.slot;
      top->s_inst_version = in.version;
      top->s_inst_ctx = in.ctx;
      top->s_inst_tile = uint32_t(in.line_addr >> 1);
      top->s_inst_line = in.line_addr & 1;
      for (int i = 0; i < 32; ++i) top->s_inst_data[i] = line_word(in.line_addr, in.slot, in.version, i);
    }
    top->s_retry_valid = retry_valid;
    if (retry_valid) drive_req(top->s_retry_data, retry_q.front());
    top->s_req_valid = req_valid;
    if (req_valid) drive_req(top->s_req_data, req_q.front());
    top->m_fill_ready = int(rng() % 100) < fill_ready_percent;
    top->bcast_valid = 0;
    if (bcast_at == now) {
      top->bcast_valid = 1;
      top->bcast_slot = bcast_at_slot;
      for (int i = 0; i < 4; ++i) top->bcast_desc[i] = 0;
      pack(top->bcast_desc, kDescVersion, bcast_at_version);
    }
    apply_cfg();
    bench.settle();

    // handshakes, in the order the unit serves them
    bool inst_take = inst_valid && top->s_inst_ready;
    bool retry_take = retry_valid && top->s_retry_ready;
    bool req_take = req_valid && top->s_req_ready;
    bool sweep_take = sweep_valid && top->sweep_ready;
    check(int(inst_take) + int(retry_take) + int(req_take) + int(sweep_take) <= 1, "one operation per clock");
    bool sweep_gave_way = sweep_valid && !top->sweep_ready && !inst_valid;
    check(!sweep_gave_way || retry_take || req_take, "sweep step waits only for an install or a lookup");
    check(!sweep_gave_way || !sweep_waited, "sweep step waits for at most one lookup");
    if (sweep_take) sweep_waited = false;
    else if (sweep_gave_way) sweep_waited = true;
    for (const ShadowChange& change : shadow_plan) {
      if (change.at == now) model.shadow[change.slot] = change.version;
    }
    if (inst_take) on_install(inst_q.front());
    if (sweep_take) {
      ++sweeps_taken;
      sweeps_cleared += model.sweep(sweep_q.front().set, sweep_q.front().way);
    }
    if (retry_take) on_lookup(retry_q.front(), false);
    if (req_take) on_lookup(req_q.front(), true);

    // outputs
    if (top->m_miss_valid) {
      observed.push_back('M');
      Req got;
      got.l1 = int(unpack(top->m_miss_data, kReqL1));
      got.miss_id = int(unpack(top->m_miss_data, kReqMissId));
      got.slot = int(unpack(top->m_miss_data, kReqSlot));
      got.version = int(unpack(top->m_miss_data, kReqVersion));
      got.ctx = int(unpack(top->m_miss_data, kReqCtx));
      got.line_addr = (unpack(top->m_miss_data, kReqTile) << 1) | unpack(top->m_miss_data, kReqLine);
      got.sector = int(unpack(top->m_miss_data, kReqSector));
      got.outdated = unpack(top->m_miss_data, kReqOutdated);
      if (exp_miss.empty()) {
        check(false, "unexpected miss");
      } else {
        ExpMiss e = exp_miss.front();
        exp_miss.pop_front();
        check(got.line_addr == e.req.line_addr && got.slot == e.req.slot && got.version == e.req.version &&
                  got.miss_id == e.req.miss_id && got.l1 == e.req.l1 && got.sector == e.req.sector &&
                  got.outdated == e.req.outdated && got.ctx == e.req.ctx,
              "miss packet equals the request");
        check(bool(top->m_miss_outdated) == e.outdated, "miss outdated flag");
        if (auto_install && !e.outdated) {
          Inst in;
          in.entry = next_entry++ & 63;
          in.slot = e.req.slot;
          in.version = e.req.version;
          in.ctx = e.req.ctx;
          in.line_addr = e.req.line_addr;
          in.at = now + install_delay;
          inst_q.push_back(in);
        }
        if (retry_misses && rng() % 4 == 0) {
          Req again = e.req;
          again.at = now + 1 + rng() % 4;
          retry_q.push_back(again);
        }
      }
    }
    if (top->m_fill_valid && top->m_fill_ready) {
      observed.push_back('H');
      if (exp_fill.empty()) {
        check(false, "unexpected fill");
      } else {
        ExpFill e = exp_fill.front();
        exp_fill.pop_front();
        bool ok = int(unpack(top->m_fill_data, kFillL1)) == e.l1 &&
                  int(unpack(top->m_fill_data, kFillMissId)) == e.miss_id &&
                  unpack(top->m_fill_data, kFillError) == 0;
        for (int i = 0; i < 16 && ok; ++i) {
          uint32_t want = line_word(e.line_addr, e.slot, e.version, e.sector * 16 + i);
          ok = uint32_t(field(top->m_fill_data, kFillDataLsb + 32 * i, 32)) == want;
        }
        check(ok, "hit fill packet and sector data");
      }
    }
    if (top->m_inst_done_valid) {
      if (exp_done.empty()) {
        check(false, "unexpected install done");
      } else {
        check(int(top->m_inst_done_entry) == exp_done.front(), "install done entry");
        exp_done.pop_front();
      }
    }
    stat_hits += top->stat_hit;
    stat_misses += top->stat_miss;

    if (!bench.tick()) check(false, "bound checker assertions");
    ++cycle;
    if (inst_take) inst_q.pop_front();
    if (retry_take) retry_q.pop_front();
    if (req_take) req_q.pop_front();
    if (sweep_take) sweep_q.pop_front();
    if (cycle > kWatchdog) {
      std::printf("FAIL watchdog at cycle %llu\n", (unsigned long long)cycle);
      std::printf("%d passed, %d failed\n", passed, failed + 1);
      std::exit(1);
    }
  }

  bool busy() const {
    return !req_q.empty() || !retry_q.empty() || !inst_q.empty() || !sweep_q.empty() || !exp_fill.empty() ||
           !exp_miss.empty() || !exp_done.empty();
  }

  void drain() {
    uint64_t start = cycle;
    while (busy() && cycle - start < 20000) tick();
    check(!busy(), "pipeline drains");
    for (int i = 0; i < 8; ++i) tick();
  }

  void reset() {
    top->rst_n = 0;
    top->enable = 0;
    top->s_req_valid = 0;
    top->s_retry_valid = 0;
    top->s_inst_valid = 0;
    top->bcast_valid = 0;
    top->sweep_valid = 0;
    top->sweep_index = 0;
    req_q.clear();
    sweep_q.clear();
    sweep_waited = false;
    shadow_plan.clear();
    retry_q.clear();
    inst_q.clear();
    exp_fill.clear();
    exp_miss.clear();
    exp_done.clear();
    for (int i = 0; i < 4; ++i) {
      apply_cfg();
      bench.settle();
      bench.tick();
      ++cycle;
    }
    top->rst_n = 1;
    model.reset();
    top->enable = 1;
    uint64_t start = cycle;
    bool ready_early = false;
    bench.settle();
    while (!top->init_done && cycle - start < 4096) {
      ready_early |= top->s_req_ready || top->s_inst_ready || top->s_retry_ready;
      if (!bench.tick()) check(false, "bound checker assertions");
      ++cycle;
    }
    check(top->init_done && cycle - start <= 2048, "init walk ends within 2048 clocks");
    check(!ready_early, "ready low during the init walk");
  }

  // a commit broadcast planned for a later clock
  void bcast_later(uint64_t at, int slot, int version) {
    bcast_at = at;
    bcast_at_slot = slot;
    bcast_at_version = version;
  }

  void bcast(int slot, int version) {
    bcast_later(cycle, slot, version);
    tick();
    model.shadow[slot] = version;
    for (int i = 0; i < 4; ++i) tick();
  }

  // one lookup alone, returning what the unit answered
  char lookup_alone(Req r) {
    r.at = cycle;
    req_q.push_back(r);
    size_t before = observed.size();
    drain();
    return observed.size() == before + 1 ? observed.back() : '?';
  }

  int install_alone(Inst in) {
    in.at = cycle;
    inst_q.push_back(in);
    drain();
    return install_results.back();
  }
};

Req make_req(uint64_t line_addr, int slot, int version, int ctx, int sector = 0) {
  Req r;
  r.line_addr = line_addr;
  r.slot = slot;
  r.version = version;
  r.ctx = ctx;
  r.sector = sector;
  r.l1 = int(line_addr % 8);
  r.miss_id = int((line_addr >> 3) % 32);
  return r;
}

Inst make_inst(uint64_t line_addr, int slot, int version, int ctx, int entry) {
  Inst in;
  in.line_addr = line_addr;
  in.slot = slot;
  in.version = version;
  in.ctx = ctx;
  in.entry = entry;
  return in;
}

void basic(Smoke& b) {
  b.bcast(5, 1);
  uint64_t a = line_in_set(9, 0x123456);
  b.check(b.lookup_alone(make_req(a, 5, 1, 0)) == 'M', "cold lookup misses");
  b.check(b.lookup_alone(make_req(a, 5, 1, 0, 0)) == 'H', "installed line hits, sector 0");
  b.check(b.lookup_alone(make_req(a, 5, 1, 0, 1)) == 'H', "installed line hits, sector 1");

  // a commit makes the old line stale; old requests still hit it
  b.bcast(5, 2);
  b.check(b.lookup_alone(make_req(a, 5, 1, 0)) == 'H', "old version still hits its own line");
  b.check(b.lookup_alone(make_req(a, 5, 2, 0)) == 'M', "new version misses");
  b.check(b.lookup_alone(make_req(a, 5, 2, 0)) == 'H', "new version hits after install");
  int stale = 0;
  for (auto& way : b.model.sets[9]) stale += way.valid && way.stale;
  b.check(stale == 1, "old line marked stale");

  // outdated requests never hit
  Req outdated = make_req(a, 5, 2, 0);
  outdated.outdated = true;
  b.check(b.lookup_alone(outdated) == 'M', "outdated request misses a resident line");

  // an install under another version than the shadow installs nothing
  b.auto_install = false;
  uint64_t c = line_in_set(9, 0x777);
  b.check(b.install_alone(make_inst(c, 5, 1, 0, 3)) == -2, "old-version install refused");
  b.check(b.lookup_alone(make_req(c, 5, 1, 0)) == 'M', "refused line not resident");
  b.check(b.install_alone(make_inst(a, 5, 2, 0, 4)) == -1, "install of a resident line skipped");
  b.auto_install = true;
}

void masks_and_rrip(Smoke& b) {
  b.auto_install = false;
  b.model.part_mode = kPartitioned;
  b.model.way_mask[1] = 0x000f;
  b.model.way_mask[2] = 0x00f0;
  b.model.way_mask[3] = 0x0000;
  b.bcast(7, 3);
  const int set = 40;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 8; ++i) lines.push_back(line_in_set(set, 0x4000 + i));

  // four lines fill ways 0 to 3 of context 1
  for (int i = 0; i < 4; ++i) b.check(b.install_alone(make_inst(lines[i], 7, 3, 1, i)) == i, "fill invalid ways in order");
  // line 0 hit drops to rrpv 0, the others sit at 2
  b.check(b.lookup_alone(make_req(lines[0], 7, 3, 1)) == 'H', "line 0 hits");
  // none at 3: age the mask by one, victim is way 1
  b.check(b.install_alone(make_inst(lines[4], 7, 3, 1, 4)) == 1, "srrip victim after aging");
  // ways 2 and 3 are now at 3
  b.check(b.install_alone(make_inst(lines[5], 7, 3, 1, 5)) == 2, "srrip victim at rrpv 3");
  b.check(b.lookup_alone(make_req(lines[1], 7, 3, 1)) == 'M', "evicted line misses");
  b.check(b.lookup_alone(make_req(lines[0], 7, 3, 1)) == 'H', "recently hit line stays");

  // context 2 allocates only in ways 4 to 7, context 3 nowhere
  b.check(b.install_alone(make_inst(lines[6], 7, 3, 2, 6)) == 4, "context 2 stays in its mask");
  b.check(b.install_alone(make_inst(lines[7], 7, 3, 3, 7)) == -2, "empty mask installs nothing");
  b.check(b.lookup_alone(make_req(lines[6], 7, 3, 1)) == 'H', "lines hit from any context");

  // stereo: contexts 1 and 2 share ways 0 to 7
  b.model.part_mode = kStereo;
  b.model.stereo_a = 1;
  b.model.stereo_b = 2;
  b.check(b.install_alone(make_inst(line_in_set(set, 0x5000), 7, 3, 2, 8)) == 5, "stereo union mask");

  // a stale line goes first
  b.model.part_mode = kPartitioned;
  b.bcast(7, 4);
  b.lookup_alone(make_req(lines[0], 7, 4, 1));
  b.check(b.install_alone(make_inst(line_in_set(set, 0x5001), 7, 4, 1, 9)) == 0, "stale line replaced first");
  b.model.part_mode = kShared;
  b.auto_install = true;
}

// an install replacing P, then a lookup of P a few clocks later, must miss
void hazard(Smoke& b) {
  b.auto_install = false;
  b.bcast(11, 9);
  for (int gap = 0; gap <= 4; ++gap) {
    int set = 60 + gap;
    uint64_t p = line_in_set(set, 0x9000);
    b.install_alone(make_inst(p, 11, 9, 0, 0));
    for (int i = 1; i < kWays; ++i) b.install_alone(make_inst(line_in_set(set, 0x9000 + i), 11, 9, 0, i));
    uint64_t q = line_in_set(set, 0x9100);
    Inst in = make_inst(q, 11, 9, 0, 20);
    in.at = b.cycle;
    b.inst_q.push_back(in);
    Req r = make_req(p, 11, 9, 0);
    r.at = b.cycle + 1 + gap;
    b.req_q.push_back(r);
    Req other = make_req(line_in_set(set, 0x9003), 11, 9, 0);
    other.at = r.at;
    b.req_q.push_back(other);
    Req fresh = make_req(q, 11, 9, 0, 1);
    fresh.at = r.at;
    b.req_q.push_back(fresh);
    size_t before = b.observed.size();
    b.drain();
    b.check(b.install_results.back() == 0, "install replaces way 0");
    std::vector<char> seen(b.observed.begin() + long(before), b.observed.end());
    int misses = 0, hits = 0;
    for (char c : seen) (c == 'M' ? misses : hits)++;
    b.check(misses == 1 && hits == 2, "replaced line misses, neighbours and new line hit");
  }
  b.auto_install = true;
}

// a commit that reaches the slice around an install refuses it
void commit_race(Smoke& b) {
  b.auto_install = false;
  for (int k = -2; k <= 2; ++k) {
    int slot = 20 + k + 2;
    b.bcast(slot, 1);
    uint64_t line = line_in_set(70 + k + 2, 0x3300);
    Inst in = make_inst(line, slot, 1, 0, 30);
    uint64_t commit = b.cycle + 4;
    in.at = commit + k;
    b.inst_q.push_back(in);
    b.bcast_later(commit, slot, 2);
    // the reference applies the commit before the install, as the unit must
    b.model.shadow[slot] = 2;
    b.drain();
    b.check(b.install_results.back() == -2, "install racing a commit is refused");
    b.check(b.lookup_alone(make_req(line, slot, 1, 0)) == 'M', "racing install left no line");
  }

  // a lookup of the old version accepted from three clocks before the commit on is outdated
  for (int k = -3; k <= 3; ++k) {
    int slot = 30 + k + 3;
    b.bcast(slot, 1);
    Req r = make_req(line_in_set(80 + k + 3, 0x3400), slot, 1, 0);
    uint64_t commit = b.cycle + 5;
    r.at = commit + k;
    b.req_q.push_back(r);
    b.bcast_later(commit, slot, 2);
    b.model.shadow[slot] = 2;
    b.drain();
  }
  b.auto_install = true;
}

// hits issued back to back leave at one per clock
void hit_rate(Smoke& b) {
  b.bcast(12, 5);
  std::vector<uint64_t> lines;
  for (int i = 0; i < 32; ++i) lines.push_back(line_in_set(i, 0x7100 + i));
  for (uint64_t line : lines) b.lookup_alone(make_req(line, 12, 5, 0));
  b.fill_ready_percent = 100;
  uint64_t start = b.cycle;
  for (int n = 0; n < 256; ++n) {
    Req r = make_req(lines[n % 32], 12, 5, 0, n & 1);
    r.at = start;
    b.req_q.push_back(r);
  }
  size_t before = b.observed.size();
  while (b.observed.size() < before + 256 && b.cycle - start < 2000) b.tick();
  uint64_t took = b.cycle - start;
  b.check(took <= 256 + 8, "256 hits within 264 clocks");
  std::printf("256 back-to-back hits took %llu clocks\n", (unsigned long long)took);
  b.drain();
}

int way_of(Smoke& b, uint64_t line_addr, int slot, int version) {
  return b.model.find(b.model.sets[set_of(line_addr)], line_addr, slot, version);
}

void sweep_one(Smoke& b, int set, int way) {
  b.sweep_q.push_back({set, way, b.cycle});
  b.drain();
}

// a current line stays, an old line goes, and an invalid way is left alone
void sweep_basic(Smoke& b) {
  b.auto_install = false;
  const int set = 44;
  b.bcast(50, 1);
  uint64_t old_line = line_in_set(set, 0xa100);
  uint64_t kept_line = line_in_set(set, 0xa200);
  b.check(b.install_alone(make_inst(old_line, 50, 1, 0, 1)) == 0, "old line installed in way 0");
  b.check(b.install_alone(make_inst(kept_line, 50, 1, 0, 2)) == 1, "current line installed in way 1");
  for (int way = 0; way < kWays; ++way) sweep_one(b, set, way);
  b.check(b.lookup_alone(make_req(old_line, 50, 1, 0)) == 'H', "line of the current version survives a sweep");

  b.bcast(50, 2);
  b.check(b.install_alone(make_inst(kept_line, 50, 2, 0, 3)) == 2, "new version of a line installed in way 2");
  b.check(b.lookup_alone(make_req(old_line, 50, 1, 0)) == 'H', "old line still hits its own version before a sweep");
  int cleared = b.sweeps_cleared;
  for (int way = 0; way < kWays; ++way) sweep_one(b, set, way);
  b.check(b.sweeps_cleared == cleared + 2, "sweep clears the two old lines");
  b.check(b.lookup_alone(make_req(old_line, 50, 1, 0)) == 'M', "swept line misses its own version");
  b.check(b.lookup_alone(make_req(kept_line, 50, 1, 0)) == 'M', "swept line misses its own version");
  b.check(b.lookup_alone(make_req(kept_line, 50, 2, 0)) == 'H', "current line survives");
  b.check(b.install_alone(make_inst(old_line, 50, 2, 0, 4)) == 0, "swept way is invalid and taken first");
  b.auto_install = true;
}

// An install writes the swept way, or a lookup reads it, a few clocks before or after the step.
// The reference applies every operation in the order the unit accepts it.
void sweep_distance(Smoke& b) {
  b.auto_install = false;
  b.model.part_mode = kPartitioned;
  const int slot = 51;
  for (int distance = -4; distance <= 4; ++distance) {
    for (int variant = 0; variant < 2; ++variant) {
      int set = 20 + (distance + 4) * 2 + variant;
      int way = (distance + 4 + variant * 5) % kWays;
      b.model.way_mask[4] = uint16_t(1u << way);
      b.bcast(slot, 1);
      uint64_t old_line = line_in_set(set, 0xb000 + uint64_t(set));
      uint64_t new_line = line_in_set(set, 0xb400 + uint64_t(set));
      uint64_t neighbour = line_in_set(set, 0xb800 + uint64_t(set));
      b.install_alone(make_inst(old_line, slot, 1, 4, 1));
      b.model.way_mask[5] = uint16_t(1u << ((way + 1) % kWays));
      b.install_alone(make_inst(neighbour, slot, 1, 5, 2));
      b.bcast(slot, 2);

      uint64_t start = b.cycle + 2;
      uint64_t sweep_at = distance >= 0 ? start + uint64_t(distance) : start;
      uint64_t other_at = distance >= 0 ? start : start + uint64_t(-distance);
      if (variant == 0) {
        Inst in = make_inst(new_line, slot, 2, 4, 5);
        in.at = other_at;
        b.inst_q.push_back(in);
      } else {
        Req r = make_req(old_line, slot, 1, 0);
        r.at = other_at;
        b.req_q.push_back(r);
      }
      b.sweep_q.push_back({set, way, sweep_at});
      b.sweep_q.push_back({set, (way + 1) % kWays, sweep_at + 1});
      b.drain();

      bool sweep_first = distance < 0;
      if (variant == 0) {
        b.check(way_of(b, new_line, slot, 2) == way, "install took the named way");
        b.check(b.lookup_alone(make_req(new_line, slot, 2, 0)) == 'H',
                sweep_first ? "line installed after the sweep hits" : "line installed before the sweep survives it");
      } else {
        b.check(b.lookup_alone(make_req(old_line, slot, 1, 0)) == 'M', "old line gone after the sweep");
      }
      b.check(b.lookup_alone(make_req(neighbour, slot, 1, 0)) == 'M', "old neighbour swept");
    }
  }
  b.model.part_mode = kShared;
  b.auto_install = true;
}

// A commit reaches the shadow while the step is in flight. The step judges the line by the
// shadow in force when it writes, so commits up to two clocks after acceptance count.
void sweep_commit_race(Smoke& b) {
  b.auto_install = false;
  for (int offset = -5; offset <= 3; ++offset) {
    for (int back = 0; back < 2; ++back) {
      int slot = 60 + (offset + 5) * 2 + back;
      int set = 90 + (offset + 5) * 2 + back;
      b.bcast(slot, 1);
      uint64_t line = line_in_set(set, 0xc000 + uint64_t(slot));
      int way = b.install_alone(make_inst(line, slot, 1, 0, 6));
      // forward: the line is current until the commit; back: the commit restores its version
      if (back) b.bcast(slot, 2);
      int committed = back ? 1 : 2;
      uint64_t commit = b.cycle + 6;
      uint64_t step = commit + uint64_t(offset + 5) - 5;
      b.bcast_later(commit, slot, committed);
      bool in_force = commit <= step + 2;
      b.shadow_plan.push_back({in_force ? step : step + 1, slot, committed});
      b.sweep_q.push_back({set, way, step});
      b.drain();
      b.shadow_plan.clear();
      bool kept = back ? in_force : !in_force;
      b.check(b.model.sets[set][way].valid == kept, "reference decision of the racing step");
      b.check(b.lookup_alone(make_req(line, slot, 1, 0)) == (kept ? 'H' : 'M'),
              kept ? "line kept by the racing step" : "line cleared by the racing step");
    }
  }

  // an install one clock ahead of the step passes its check, then a commit two clocks after
  // the step makes the new line old
  b.model.part_mode = kPartitioned;
  b.model.way_mask[6] = 0x0100;
  const int slot = 80;
  const int set = 120;
  b.bcast(slot, 1);
  uint64_t line = line_in_set(set, 0xd000);
  uint64_t start = b.cycle + 2;
  Inst in = make_inst(line, slot, 1, 6, 7);
  in.at = start;
  b.inst_q.push_back(in);
  b.sweep_q.push_back({set, 8, start + 1});
  b.bcast_later(start + 3, slot, 2);
  b.shadow_plan.push_back({start + 1, slot, 2});
  b.drain();
  b.shadow_plan.clear();
  b.check(b.install_results.back() == 8, "install ahead of the commit written");
  b.check(b.lookup_alone(make_req(line, slot, 1, 0)) == 'M', "line installed one clock ahead is swept");
  b.model.part_mode = kShared;
  b.auto_install = true;
}

void random_traffic(Smoke& b, int rounds) {
  std::vector<uint64_t> pool;
  for (int s = 0; s < 3; ++s)
    for (int i = 0; i < 24; ++i) pool.push_back(line_in_set(100 + s, 0x20000 + s * 64 + i));
  b.retry_misses = true;
  for (int round = 0; round < rounds; ++round) {
    b.model.part_mode = int(b.rng() % 3);
    b.model.stereo_a = int(b.rng() % kCtx);
    b.model.stereo_b = int(b.rng() % kCtx);
    for (int c = 0; c < kCtx; ++c) b.model.way_mask[c] = uint16_t(b.rng() % 5 == 0 ? 0 : b.rng());
    b.fill_ready_percent = 30 + int(b.rng() % 71);
    b.install_delay = int(b.rng() % 6);
    int slot = 40 + int(b.rng() % 3);
    b.bcast(slot, (b.model.shadow[slot] + 1) & 0xff);
    uint64_t at = b.cycle;
    for (int n = 0; n < 300; ++n) {
      uint64_t line = pool[b.rng() % pool.size()];
      int s = 40 + int(line % 3);
      int version = b.model.shadow[s] - (b.rng() % 8 == 0 ? 1 : 0);
      if (b.rng() % 6 == 0) {
        Inst in = make_inst(line, s, version & 0xff, int(b.rng() % kCtx), int(b.rng() % 64));
        in.at = at;
        b.inst_q.push_back(in);
      } else {
        Req r = make_req(line, s, version & 0xff, int(b.rng() % kCtx), int(b.rng() % 2));
        r.outdated = b.rng() % 16 == 0;
        r.at = at;
        b.req_q.push_back(r);
      }
      if (b.rng() % 5 == 0) b.sweep_q.push_back({100 + int(b.rng() % 3), int(b.rng() % kWays), at});
      at += b.rng() % 3 == 0 ? 1 : 0;
    }
    b.drain();
  }
  b.retry_misses = false;
}

}  // namespace

int main() {
  Smoke b;
  b.reset();
  basic(b);
  masks_and_rrip(b);
  hazard(b);
  commit_race(b);
  hit_rate(b);
  sweep_basic(b);
  sweep_distance(b);
  sweep_commit_race(b);
  random_traffic(b, 40);
  std::printf("%d sweep steps, %d lines cleared\n", b.sweeps_taken, b.sweeps_cleared);
  b.check(b.stat_hits == b.exp_stat_hits && b.stat_misses == b.exp_stat_misses, "first-lookup statistics");

  // reset under traffic, then a request in the first clock after the walk
  for (int i = 0; i < 50; ++i) {
    Req r = make_req(line_in_set(3, 0x100 + i), 1, 0, 0);
    r.at = b.cycle;
    b.req_q.push_back(r);
  }
  for (int i = 0; i < 10; ++i) b.tick();
  b.reset();
  Req first = make_req(line_in_set(3, 0x100), 1, 0, 0);
  b.top->s_req_valid = 1;
  b.drive_req(b.top->s_req_data, first);
  b.bench.settle();
  b.check(b.top->s_req_ready, "request accepted in the first clock after the walk");
  b.check(b.lookup_alone(first) == 'M', "tags cleared by reset");

  std::printf("%d passed, %d failed\n", b.passed, b.failed);
  return b.failed == 0 ? 0 : 1;
}
