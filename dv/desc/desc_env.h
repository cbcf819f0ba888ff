#pragma once

#include "desc_bench.h"

namespace desc {

struct Result {
  uint64_t id = 0;
  uint16_t addr = 0;
  uint8_t resp = 0;
  uint32_t data = 0;
  uint64_t cycle = 0;
};

struct RefillAgent {
  double rate = 0.0;
  std::vector<int> slots;
  bool active = false;
  int slot = 0;
  std::deque<int> pending;
  uint64_t answers = 0;
};

// stimulus for the statistics inputs of one clock
struct StatEvents {
  uint32_t l1_valid = 0;
  int l1_ctx[kNumL1] = {};
  int l1_hits[kNumL1] = {};
  int l1_misses[kNumL1] = {};
  uint32_t l2_hit = 0;
  uint32_t l2_miss = 0;
  int l2_ctx[kNumSlice] = {};
  uint32_t beat = 0;
  int beat_ctx[kNumSlice] = {};
  uint32_t blocked = 0;
  uint32_t walk = 0;
  int walk_ctx[kNumSlice] = {};
  uint32_t fault = 0;
  int fault_ctx[kNumSlice] = {};
  uint32_t fault_page[kNumSlice] = {};
  int fault_kind[kNumSlice] = {};
};

class Env {
 public:
  explicit Env(uint32_t seed) : bench(seed) {}

  Bench bench;
  RegModel model;
  StatsModel stats;
  AxilMaster axil;
  RefillAgent l1[kNumL1];
  bool commit_hold = false;
  uint32_t err_event = 0;
  // clocks after the first that each slice takes to answer an invalidation
  int inval_delay[kNumSlice] = {};
  uint64_t inval_pulses = 0;
  std::function<void(Env&, StatEvents&)> stat_source;
  std::vector<Result> write_results;
  std::vector<Result> read_results;
  std::string error;
  uint64_t bcasts = 0;
  uint64_t refill_answers = 0;
  uint64_t last_bcast_cycle = 0;
  uint64_t l1_bcasts = 0;
  uint64_t init_cycles = 0;

  Vdut* dut() { return bench.dut(); }
  uint64_t cycle() const { return bench.cycle(); }

  void fail(const std::string& what) {
    if (error.empty()) error = "cycle " + std::to_string(bench.cycle()) + ": " + what;
  }

  // reset, then wait for the init walk
  bool start(int reset_cycles = 4) {
    in_reset_ = true;
    axil.clear();
    for (auto& agent : l1) {
      agent.active = false;
      agent.pending.clear();
    }
    model.reset();
    stats.reset();
    l1_pending_ = false;
    b_open_ = false;
    for (int i = 0; i < reset_cycles; i++) step();
    in_reset_ = false;
    uint64_t released = bench.cycle();
    while (!dut()->enable) {
      step();
      if (bench.cycle() - released > kInitLimit) {
        fail("init walk longer than " + std::to_string(kInitLimit) + " clocks");
        return false;
      }
    }
    init_cycles = bench.cycle() - released;
    return error.empty();
  }

  void step() {
    Vdut* d = dut();
    d->rst_n = in_reset_ ? 0 : 1;
    d->commit_hold = commit_hold;
    d->err_event = in_reset_ ? 0 : err_event;
    d->xlate_inval_delay = 0;
    for (int p = 0; p < kNumSlice; p++) put_bits(d->xlate_inval_delay, 4 * p, 4, inval_delay[p]);
    if (in_reset_) {
      d->s_axil_awvalid = 0;
      d->s_axil_wvalid = 0;
      d->s_axil_arvalid = 0;
      d->s_axil_bready = 0;
      d->s_axil_rready = 0;
    } else {
      axil.drive(bench);
    }
    drive_refills();
    StatEvents events;
    if (stat_source && !in_reset_) stat_source(*this, events);
    drive_stats(events);
    bench.settle();

    // the reset is synchronous, so outputs are defined from the first edge in reset
    if ((in_reset_ && reset_edges_ > 0) || (!in_reset_ && !d->enable)) check_quiet();
    if (!in_reset_) {
      check_b_rise();
      Response b, r;
      axil.sample(bench, b, r);
      check_bcast();
      check_refills();
      check_l1_bcast();
      check_inval();
      if (b.valid) check_b(b);
      if (r.valid) check_r(r);
      count_stats(events);
    }
    if (!bench.tick()) fail("assertion failed in a bound checker");
    reset_edges_ = in_reset_ ? reset_edges_ + 1 : 0;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) step();
  }

  bool drain(uint64_t limit = 20000, bool refills = true) {
    uint64_t begin = bench.cycle();
    while (!axil.idle() || (refills && refills_pending())) {
      step();
      if (bench.cycle() - begin > limit) {
        fail("transactions still open after " + std::to_string(limit) + " clocks");
        return false;
      }
    }
    return true;
  }

  bool refills_pending() const {
    for (const auto& agent : l1)
      if (agent.active || !agent.pending.empty()) return true;
    return false;
  }

  Result write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    uint64_t id = axil.write(addr, data, strb);
    return wait_write(id);
  }

  Result read(uint16_t addr) {
    uint64_t id = axil.read(addr);
    return wait_read(id);
  }

  Result wait_write(uint64_t id, uint64_t limit = 20000) {
    uint64_t begin = bench.cycle();
    while (bench.cycle() - begin < limit) {
      for (const auto& result : write_results)
        if (result.id == id) return result;
      step();
    }
    fail("write " + std::to_string(id) + " never answered");
    return Result{};
  }

  Result wait_read(uint64_t id, uint64_t limit = 20000) {
    uint64_t begin = bench.cycle();
    while (bench.cycle() - begin < limit) {
      for (const auto& result : read_results)
        if (result.id == id) return result;
      step();
    }
    fail("read " + std::to_string(id) + " never answered");
    return Result{};
  }

  void assert_reset(bool on) {
    in_reset_ = on;
    if (on) {
      l1_pending_ = false;
      b_open_ = false;
    }
  }

  // reads whose value depends on timing are left to the test
  static bool timing_dependent(uint16_t addr) {
    addr &= 0xFFFC;
    return addr == kStatus || addr == kErrStatus || addr == kXlateFault || RegModel::stats_addr(addr);
  }

 private:
  bool in_reset_ = true;
  bool l1_pending_ = false;
  bool b_open_ = false;
  int l1_slot_ = 0;
  Record l1_old_;
  Record l1_new_;
  int reset_edges_ = 0;

  void check_quiet() {
    Vdut* d = dut();
    if (d->s_axil_awready || d->s_axil_wready || d->s_axil_arready) fail("ready during init");
    // the table opens its refill port when its own walk ends, a clock before enable
    if (in_reset_ && d->refill_ready) fail("refill ready during reset");
    if (d->s_axil_bvalid || d->s_axil_rvalid) fail("response during init");
    if (d->bcast_valid || d->l1_bcast_valid || d->refill_rsp_valid)
      fail("broadcast or refill answer during init");
    if (in_reset_ && d->irq) fail("irq during reset");
  }

  void drive_refills() {
    Vdut* d = dut();
    uint32_t valid = 0;
    for (int k = 0; k < kNumL1; k++) {
      RefillAgent& agent = l1[k];
      if (!in_reset_ && !agent.active && agent.pending.size() < 6 && bench.chance(agent.rate)) {
        agent.active = true;
        agent.slot = agent.slots.empty() ? static_cast<int>(bench.below(kNumSlot))
                                         : agent.slots[bench.below(agent.slots.size())];
      }
      if (agent.active) valid |= 1u << k;
      put_bits(d->refill_slot, k * kSlotW, kSlotW,
               agent.active ? agent.slot : bench.below(kNumSlot));
    }
    d->refill_valid = valid;
  }

  void drive_stats(const StatEvents& e) {
    Vdut* d = dut();
    d->l1_stat_valid = e.l1_valid;
    for (int k = 0; k < kNumL1; k++) {
      put_bits(d->l1_stat_ctx, 3 * k, 3, e.l1_ctx[k]);
      put_bits(d->l1_stat_hits, 3 * k, 3, e.l1_hits[k]);
      put_bits(d->l1_stat_misses, 3 * k, 3, e.l1_misses[k]);
    }
    d->l2_stat_hit = e.l2_hit;
    d->l2_stat_miss = e.l2_miss;
    d->fill_stat_beat = e.beat;
    for (int p = 0; p < kNumSlice; p++) {
      put_bits(d->l2_stat_ctx, 3 * p, 3, e.l2_ctx[p]);
      put_bits(d->fill_stat_ctx, 3 * p, 3, e.beat_ctx[p]);
    }
    d->ctx_blocked = e.blocked;
    d->xlate_walk_valid = e.walk;
    d->xlate_fault_valid = e.fault;
    for (int p = 0; p < kNumSlice; p++) {
      put_bits(d->xlate_walk_ctx, 3 * p, 3, e.walk_ctx[p]);
      put_bits(d->xlate_fault_ctx, 3 * p, 3, e.fault_ctx[p]);
      put_bits(d->xlate_fault_page, 24 * p, 24, e.fault_page[p]);
      put_bits(d->xlate_fault_kind, 2 * p, 2, e.fault_kind[p]);
    }
  }

  void count_stats(const StatEvents& e) {
    for (int k = 0; k < kNumL1; k++) {
      if (!((e.l1_valid >> k) & 1)) continue;
      stats.add(e.l1_ctx[k], 0, e.l1_hits[k]);
      stats.add(e.l1_ctx[k], 1, e.l1_misses[k]);
    }
    for (int p = 0; p < kNumSlice; p++) {
      if ((e.l2_hit >> p) & 1) stats.add(e.l2_ctx[p], 2, 1);
      if ((e.l2_miss >> p) & 1) stats.add(e.l2_ctx[p], 3, 1);
      if ((e.beat >> p) & 1) stats.add(e.beat_ctx[p], 4, 32);
      if ((e.walk >> p) & 1) stats.add(e.walk_ctx[p], 6, 1);
      if ((e.fault >> p) & 1) stats.add(e.fault_ctx[p], 7, 1);
    }
    for (int p = 0; p < kNumSlice; p++) {
      if ((e.fault >> p) & 1) {
        model.fault(e.fault_ctx[p], e.fault_page[p], e.fault_kind[p]);
        break;
      }
    }
    for (int c = 0; c < kNumCtx; c++) {
      bool stalled = false;
      for (int p = 0; p < kNumSlice; p++) stalled |= (e.blocked >> (p * kNumCtx + c)) & 1;
      if (stalled) stats.add(c, 5, 1);
    }
  }

  static bool version_word(uint16_t addr) {
    return (addr & 0x8000) && (((addr >> 2) & 7) == 7);
  }

  // the broadcast belongs to the oldest write not yet answered
  void check_bcast() {
    Vdut* d = dut();
    if (!d->bcast_valid) return;
    bcasts++;
    last_bcast_cycle = bench.cycle();
    int slot = d->bcast_slot;
    if (axil.writes.empty()) {
      fail("broadcast without a write");
      return;
    }
    WriteTxn& t = axil.writes.front();
    int t_slot = (t.addr >> 5) & 0x3FF;
    if (!version_word(t.addr) || t_slot != slot || t.committed) {
      fail("broadcast of slot " + std::to_string(slot) + " not owned by the oldest write");
      return;
    }
    l1_old_ = model.desc.record(slot);
    Words w = model.desc.commit(slot, t.data, t.strb);
    Record expected = pack(w);
    l1_pending_ = true;
    l1_slot_ = slot;
    l1_new_ = expected;
    Record seen = record_of(d->bcast_desc);
    if (seen != expected)
      fail("broadcast slot " + std::to_string(slot) + " desc " + seen.text() + " expected " +
           expected.text());
    t.committed = true;
    t.bcast_cycle = bench.cycle();
  }

  // The first clock of the B response of a version write is the clock after its l1 broadcast,
  // in which the l1s apply it.
  void check_b_rise() {
    Vdut* d = dut();
    if (d->s_axil_bvalid && !b_open_ && !axil.writes.empty()) {
      const WriteTxn& t = axil.writes.front();
      if (!(t.addr & 0x8000) && RegModel::inval_mask(t.addr, t.data, t.strb) != 0) {
        int slowest = 0;
        for (int p = 0; p < kNumSlice; p++) slowest = std::max(slowest, inval_delay[p]);
        if (!t.invalidated || bench.cycle() != t.inval_cycle + 2 + slowest)
          fail("B of the invalidating write " + hex(t.addr) + " rose " +
               (t.invalidated ? std::to_string(bench.cycle() - t.inval_cycle) + " clocks after"
                              : std::string("before")) +
               " its pulse, expected " + std::to_string(2 + slowest));
      }
      if (version_word(t.addr) && (!t.l1_committed || bench.cycle() != t.l1_bcast_cycle + 1))
        fail("B of slot " + std::to_string((t.addr >> 5) & 0x3FF) + " rose " +
             (t.l1_committed ? std::to_string(bench.cycle() - t.l1_bcast_cycle) + " clocks after"
                             : std::string("before")) +
             " the l1 broadcast, expected 1 clock after");
    }
    b_open_ = d->s_axil_bvalid && !d->s_axil_bready;
  }

  // the l1 broadcast follows the broadcast of the oldest write, with its old descriptor
  void check_l1_bcast() {
    Vdut* d = dut();
    if (!d->l1_bcast_valid) return;
    l1_bcasts++;
    int slot = d->l1_bcast_slot;
    if (!l1_pending_ || axil.writes.empty() || !axil.writes.front().committed ||
        axil.writes.front().l1_committed) {
      fail("l1 broadcast of slot " + std::to_string(slot) + " without a broadcast before it");
      return;
    }
    WriteTxn& t = axil.writes.front();
    Record seen = record_of(d->l1_bcast_desc);
    Record seen_old = record_of(d->l1_bcast_old_desc);
    if (slot != l1_slot_ || seen != l1_new_ || seen_old != l1_old_)
      fail("l1 broadcast slot " + std::to_string(slot) + " desc " + seen.text() + " old " +
           seen_old.text() + " expected slot " + std::to_string(l1_slot_) + " desc " +
           l1_new_.text() + " old " + l1_old_.text());
    l1_pending_ = false;
    t.l1_committed = true;
    t.l1_bcast_cycle = bench.cycle();
  }

  // an invalidation pulse belongs to the oldest write, which has no B yet
  void check_inval() {
    Vdut* d = dut();
    if (!d->xlate_inval_valid) return;
    inval_pulses++;
    if (axil.writes.empty()) {
      fail("invalidation without a write");
      return;
    }
    WriteTxn& t = axil.writes.front();
    uint32_t mask = (t.addr & 0x8000) ? 0 : RegModel::inval_mask(t.addr, t.data, t.strb);
    if (mask == 0 || t.invalidated || d->xlate_inval_mask != mask) {
      fail("invalidation of mask " + hex(d->xlate_inval_mask) + " not owned by the oldest write " +
           hex(t.addr));
      return;
    }
    t.invalidated = true;
    t.inval_cycle = bench.cycle();
  }

  void check_refills() {
    Vdut* d = dut();
    uint32_t valid = d->refill_rsp_valid;
    if (valid & (valid - 1)) fail("two refill answers in one clock");
    for (int k = 0; k < kNumL1; k++) {
      if (!((valid >> k) & 1)) continue;
      RefillAgent& agent = l1[k];
      int slot = d->refill_rsp_slot;
      if (agent.pending.empty()) {
        fail("refill answer to L1 " + std::to_string(k) + " without a request");
        continue;
      }
      int expected_slot = agent.pending.front();
      agent.pending.pop_front();
      agent.answers++;
      refill_answers++;
      if (slot != expected_slot) {
        fail("refill answer slot " + std::to_string(slot) + " expected " +
             std::to_string(expected_slot));
        continue;
      }
      // the l1s keep the old descriptor until the l1 broadcast of a commit
      Record seen = record_of(d->refill_rsp_desc);
      bool before_l1 = l1_pending_ && l1_slot_ == slot;
      Record current = before_l1 ? l1_old_ : model.desc.record(slot);
      if (d->l1_bcast_valid) fail("refill answer in the clock of an l1 broadcast");
      if (seen == current) continue;
      fail("refill answer slot " + std::to_string(slot) + " desc " + seen.text() +
           " expected " + current.text() + (before_l1 ? " (before the l1 broadcast)" : ""));
    }

    // requests taken this clock
    for (int k = 0; k < kNumL1; k++) {
      RefillAgent& agent = l1[k];
      if (agent.active && ((d->refill_ready >> k) & 1)) {
        agent.pending.push_back(agent.slot);
        agent.active = false;
      }
    }
  }

  void check_b(const Response& b) {
    if (axil.writes.empty()) {
      fail("B without a write");
      return;
    }
    WriteTxn t = axil.writes.front();
    axil.writes.pop_front();
    uint8_t expected;
    if (t.addr & 0x8000) {
      int slot = (t.addr >> 5) & 0x3FF;
      int word = (t.addr >> 2) & 7;
      if (word == 7) {
        expected = kOkay;
        if (!t.committed || !t.l1_committed)
          fail("B of the version write of slot " + std::to_string(slot) + " before its broadcasts");
        else if (bench.cycle() < t.bcast_cycle + 3)
          fail("B of slot " + std::to_string(slot) + " only " +
               std::to_string(bench.cycle() - t.bcast_cycle) + " clocks after the broadcast");
      } else {
        expected = model.stage(slot, word, t.data, t.strb);
      }
    } else {
      expected = model.write(t.addr, t.data, t.strb);
    }
    if (b.resp != expected)
      fail("write " + hex(t.addr) + " data " + hex(t.data) + " strb " + hex(t.strb) + " resp " +
           std::to_string(b.resp) + " expected " + std::to_string(expected));
    write_results.push_back(Result{t.id, t.addr, b.resp, 0, bench.cycle()});
  }

  void check_r(const Response& r) {
    if (axil.reads.empty()) {
      fail("R without a read");
      return;
    }
    ReadTxn t = axil.reads.front();
    axil.reads.pop_front();
    read_results.push_back(Result{t.id, t.addr, r.resp, r.data, bench.cycle()});
    uint16_t addr = t.addr & 0xFFFC;
    if (addr & 0x8000) {
      int slot = (addr >> 5) & 0x3FF;
      int word = (addr >> 2) & 7;
      uint32_t expected = model.desc.read(slot, word);
      if (r.resp != kOkay || r.data != expected) {
        // a commit of this slot in flight may be read either side
        bool racing = false;
        for (const auto& w : axil.writes)
          if (version_word(w.addr) && ((w.addr >> 5) & 0x3FF) == slot && !w.committed &&
              model.desc.preview(slot, w.data, w.strb)[word] == r.data)
            racing = true;
        if (!racing || r.resp != kOkay)
          fail("descriptor read " + hex(addr) + " " + hex(r.data) + " expected " + hex(expected));
      }
      return;
    }
    if (RegModel::stats_addr(addr)) {
      bool mapped = RegModel::stats_mapped(addr);
      if (!mapped) model.config_error();
      if (r.resp != (mapped ? kOkay : kSlvErr)) fail("statistics read " + hex(addr) + " resp");
      if (!mapped && r.data != 0) fail("statistics read " + hex(addr) + " SLVERR with data " + hex(r.data));
      return;
    }
    uint32_t expected = 0;
    bool mapped = model.read(addr, expected);
    if (!mapped) model.config_error();
    if (r.resp != (mapped ? kOkay : kSlvErr)) {
      fail("read " + hex(addr) + " resp " + std::to_string(r.resp));
      return;
    }
    if (!mapped && r.data != 0) fail("read " + hex(addr) + " SLVERR with data " + hex(r.data));
    if (mapped && !timing_dependent(addr) && r.data != expected)
      fail("read " + hex(addr) + " " + hex(r.data) + " expected " + hex(expected));
  }
};

}  // namespace desc
