#pragma once

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vdut.h"

namespace desc {

constexpr int kNumL1 = 8;
constexpr int kNumSlice = 4;
// reduced builds set the context count to match NUM_CTX
#ifndef DESC_NUM_CTX
#define DESC_NUM_CTX 8
#endif
constexpr int kNumCtx = DESC_NUM_CTX;
constexpr int kNumSlot = 1024;
constexpr int kSlotW = 10;
constexpr uint64_t kInitLimit = 2048;

constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlvErr = 2;

// register map
constexpr uint16_t kId = 0x0000;
constexpr uint16_t kStatus = 0x0004;
constexpr uint16_t kControl = 0x0008;
constexpr uint16_t kErrStatus = 0x000C;
constexpr uint16_t kErrIrqEn = 0x0010;
constexpr uint16_t kBeatCap = 0x0014;
constexpr uint16_t kScrubRate = 0x0018;
constexpr uint16_t kStatsCtrl = 0x001C;
constexpr uint16_t kXlateInval = 0x0020;
constexpr uint16_t kXlateFault = 0x0024;
constexpr uint16_t kGlobalEnd = 0x0028;
constexpr uint16_t kCtxBase = 0x0100;
constexpr uint16_t kWayMask = 0x00;
constexpr uint16_t kWeight = 0x04;
constexpr uint16_t kQuota = 0x08;
constexpr uint16_t kFloor = 0x0C;
constexpr uint16_t kTbRate = 0x10;
constexpr uint16_t kTbDepth = 0x14;
constexpr uint16_t kXlate = 0x18;
constexpr uint16_t kXlateHi = 0x1C;
constexpr uint16_t kStatsBase = 0x1000;
constexpr uint16_t kDescBase = 0x8000;
constexpr uint32_t kBlockId = 0x43544331;
constexpr int kErrConfig = 5;
constexpr int kErrXlate = 6;
constexpr uint32_t kErrMask = 0x7F;
constexpr int kStatKinds = 8;

inline uint16_t ctx_addr(int ctx, uint16_t offset) { return kCtxBase + 32 * ctx + offset; }
inline uint16_t stat_addr(int ctx, int kind, bool high) {
  return kStatsBase + 64 * ctx + 8 * kind + (high ? 4 : 0);
}
inline uint16_t desc_addr(int slot, int word) { return kDescBase + 32 * slot + 4 * word; }

// bits of each descriptor word that exist
constexpr uint32_t kWordMask[8] = {0xFFFFF000u, 0xFFu, 0xFFFFu, 0x717u,
                                   0xFFFFF000u, 0xFFu, 0xFFFFFFFFu, 0xFFu};

inline uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  return mask;
}

// port bit access, wide ports are arrays of 32-bit words
template <typename Port>
void put_bits(Port& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    int target = lsb + bit;
    bool set = (value >> bit) & 1u;
    if constexpr (std::is_integral<Port>::value) {
      Port mask = static_cast<Port>(Port(1) << target);
      port = set ? static_cast<Port>(port | mask) : static_cast<Port>(port & ~mask);
    } else {
      uint32_t mask = 1u << (target % 32);
      port[target / 32] = set ? (port[target / 32] | mask) : (port[target / 32] & ~mask);
    }
  }
}

template <typename Port>
uint64_t get_bits(const Port& port, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int source = lsb + bit;
    bool set;
    if constexpr (std::is_integral<Port>::value) {
      set = (static_cast<uint64_t>(port) >> source) & 1u;
    } else {
      set = (port[source / 32] >> (source % 32)) & 1u;
    }
    if (set) value |= 1ull << bit;
  }
  return value;
}

// 128-bit descriptor record
struct Record {
  uint32_t word[4] = {0, 0, 0, 0};
  bool operator==(const Record& other) const {
    for (int i = 0; i < 4; i++)
      if (word[i] != other.word[i]) return false;
    return true;
  }
  bool operator!=(const Record& other) const { return !(*this == other); }
  void set(int lsb, int width, uint64_t value) { put_bits(word, lsb, width, value); }
  std::string text() const {
    char buffer[48];
    std::snprintf(buffer, sizeof buffer, "%08x_%08x_%08x_%08x", word[3], word[2], word[1], word[0]);
    return buffer;
  }
};

using Words = std::array<uint32_t, 8>;

// record layout of the shared definitions
inline Record pack(const Words& w) {
  Record r;
  r.set(0, 1, w[3] & 1);
  r.set(1, 28, (static_cast<uint64_t>(w[1] & 0xFF) << 20) | (w[0] >> 12));
  r.set(29, 16, w[2] & 0xFFFF);
  r.set(45, 2, (w[3] >> 1) & 3);
  r.set(47, 1, (w[3] >> 4) & 1);
  r.set(48, 28, (static_cast<uint64_t>(w[5] & 0xFF) << 20) | (w[4] >> 12));
  r.set(76, 3, (w[3] >> 8) & 7);
  r.set(79, 32, w[6]);
  r.set(111, 8, w[7] & 0xFF);
  return r;
}

template <typename Port>
Record record_of(const Port& port) {
  Record r;
  for (int i = 0; i < 4; i++) r.word[i] = port[i];
  return r;
}

// descriptor table as software sees it
class DescModel {
 public:
  DescModel() { reset(); }

  void reset() {
    for (auto& slot : committed_) slot.fill(0);
    words_ = 0;
    owner_ = 0;
    strb_.fill(0);
    data_.fill(0);
  }

  uint8_t stage(int slot, int word, uint32_t data, uint8_t strb) {
    if (words_ != 0 && owner_ != slot) return kSlvErr;
    owner_ = slot;
    words_ |= 1u << word;
    uint32_t mask = strobe_mask(strb);
    data_[word] = (data_[word] & ~mask) | (data & mask);
    strb_[word] |= strb & 0xF;
    return kOkay;
  }

  Words preview(int slot, uint32_t data, uint8_t strb) const {
    Words w = committed_[slot];
    if (words_ != 0 && owner_ == slot) {
      for (int i = 0; i < 7; i++) {
        uint32_t mask = strobe_mask(strb_[i]);
        w[i] = ((w[i] & ~mask) | (data_[i] & mask)) & kWordMask[i];
      }
    }
    if (strb & 1) w[7] = data & 0xFF;
    return w;
  }

  Words commit(int slot, uint32_t data, uint8_t strb) {
    Words w = preview(slot, data, strb);
    committed_[slot] = w;
    if (owner_ == slot) {
      words_ = 0;
      strb_.fill(0);
    }
    return w;
  }

  uint32_t read(int slot, int word) const { return committed_[slot][word]; }
  Record record(int slot) const { return pack(committed_[slot]); }
  bool staging() const { return words_ != 0; }
  int owner() const { return owner_; }

 private:
  std::array<Words, kNumSlot> committed_;
  uint32_t words_;
  int owner_;
  std::array<uint8_t, 7> strb_;
  std::array<uint32_t, 7> data_;
};

// statistics counters
class StatsModel {
 public:
  static constexpr uint64_t kMax = (1ull << 48) - 1;
  void reset() {
    for (auto& c : count_) c.fill(0);
  }
  void add(int ctx, int kind, uint64_t amount) {
    uint64_t& c = count_[ctx][kind];
    c = (kMax - c < amount) ? kMax : c + amount;
  }
  uint64_t get(int ctx, int kind) const { return count_[ctx][kind]; }
  void set(int ctx, int kind, uint64_t value) { count_[ctx][kind] = value; }

 private:
  std::array<std::array<uint64_t, kStatKinds>, kNumCtx> count_{};
};

// register file as software sees it
class RegModel {
 public:
  RegModel() { reset(); }

  void reset() {
    control = 0;
    err_status = 0;
    irq_en = 0;
    beat_cap = 128;
    scrub_rate = 16;
    for (int c = 0; c < kNumCtx; c++) {
      way_mask[c] = 0xFFFF;
      weight[c] = 1;
      quota[c] = 64;
      floor[c] = 0;
      tb_rate[c] = 256;
      tb_depth[c] = 1024;
      xlate[c] = 0;
      xlate_hi[c] = 0;
    }
    fault_record = 0;
    desc.reset();
  }

  int reserve_sum(int ctx, uint32_t new_floor) const {
    int sum = 0;
    for (int c = 0; c < kNumCtx; c++) {
      uint32_t f = (c == ctx) ? new_floor : floor[c];
      sum += f == 0 ? 1 : static_cast<int>(f);
    }
    return sum;
  }

  // register words, stats and descriptors excluded; false when unmapped
  bool read(uint16_t addr, uint32_t& value, bool commit_held = false) const {
    addr &= 0xFFFC;
    value = 0;
    if (addr < kGlobalEnd) {
      switch (addr) {
        case kId: value = kBlockId; break;
        case kXlateFault: value = fault_record; break;
        case kStatus: value = 1u | (commit_held ? 2u : 0u); break;
        case kControl: value = control; break;
        case kErrStatus: value = err_status; break;
        case kErrIrqEn: value = irq_en; break;
        case kBeatCap: value = beat_cap; break;
        case kScrubRate: value = scrub_rate; break;
        default: value = 0; break;
      }
      return true;
    }
    if (addr >= 0x100 && addr < 0x100 + 32 * kNumCtx) {
      int c = (addr - 0x100) / 32;
      switch (addr & 0x1F) {
        case kWayMask: value = way_mask[c]; break;
        case kWeight: value = weight[c]; break;
        case kQuota: value = quota[c]; break;
        case kFloor: value = floor[c]; break;
        case kTbRate: value = tb_rate[c]; break;
        case kTbDepth: value = tb_depth[c]; break;
        case kXlate: value = xlate[c]; break;
        case kXlateHi: value = xlate_hi[c]; break;
        default: value = 0; break;
      }
      return true;
    }
    return false;
  }

  static bool stats_addr(uint16_t addr) { return addr >= 0x1000 && addr < 0x1200; }
  static bool stats_mapped(uint16_t addr) {
    int ctx = (addr - 0x1000) / 64;
    int kind = ((addr - 0x1000) % 64) / 8;
    return stats_addr(addr) && ctx < kNumCtx && kind < kStatKinds;
  }

  // register writes outside the descriptor window
  uint8_t write(uint16_t addr, uint32_t data, uint8_t strb) {
    addr &= 0xFFFC;
    uint32_t mask = strobe_mask(strb);
    auto merge = [&](uint32_t old) { return (old & ~mask) | (data & mask); };
    bool ok = true;
    if (addr < kGlobalEnd) {
      uint32_t v;
      switch (addr) {
        case kControl:
          v = merge(control) & 0x773;
          if ((v & 3) == 3) ok = false;
          else control = v;
          break;
        case kErrStatus:
          if (strb & 1) {
            err_status &= ~(data & kErrMask);
            if ((data >> kErrXlate) & 1) fault_record &= ~0x80000000u;
          }
          break;
        case kErrIrqEn: irq_en = merge(irq_en) & kErrMask; break;
        case kBeatCap:
          v = merge(beat_cap) & 0x3FF;
          if (v < 8 || v > 512) ok = false;
          else beat_cap = v;
          break;
        case kScrubRate:
          v = merge(scrub_rate) & 0x1FF;
          if (v < 1 || v > 256) ok = false;
          else scrub_rate = v;
          break;
        case kStatsCtrl:
          if ((strb & 1) && (data & 1)) stats_clear_count++;
          break;
        default: break;
      }
    } else if (addr >= 0x100 && addr < 0x100 + 32 * kNumCtx) {
      int c = (addr - 0x100) / 32;
      uint32_t v;
      switch (addr & 0x1F) {
        case kWayMask: way_mask[c] = merge(way_mask[c]) & 0xFFFF; break;
        case kWeight:
          v = merge(weight[c]) & 0xF;
          if (v == 0) ok = false;
          else weight[c] = v;
          break;
        case kQuota:
          v = merge(quota[c]) & 0x7F;
          if (v < 1 || v > 64 || floor[c] > v) ok = false;
          else quota[c] = v;
          break;
        case kFloor:
          v = merge(floor[c]) & 0x7F;
          if (v > quota[c] || reserve_sum(c, v) > 64) ok = false;
          else floor[c] = v;
          break;
        case kTbRate:
          v = merge(tb_rate[c]) & 0x1FF;
          if (v < 1 || v > 256) ok = false;
          else tb_rate[c] = v;
          break;
        case kTbDepth:
          v = merge(tb_depth[c]) & 0xFFFF;
          if (v < 8) ok = false;
          else tb_depth[c] = v;
          break;
        case kXlate: xlate[c] = merge(xlate[c]) & 0xFFFFF001u; break;
        case kXlateHi: xlate_hi[c] = merge(xlate_hi[c]) & 0xFFu; break;
        default: ok = false; break;
      }
    } else {
      ok = false;
    }
    if (!ok) config_error();
    return ok ? kOkay : kSlvErr;
  }

  uint8_t stage(int slot, int word, uint32_t data, uint8_t strb) {
    uint8_t resp = desc.stage(slot, word, data, strb);
    if (resp != kOkay) config_error();
    return resp;
  }

  void config_error() { err_status |= 1u << kErrConfig; }

  // contexts whose translation a write invalidates; any strobe of XLATE or XLATE_HI counts
  static uint32_t inval_mask(uint16_t addr, uint32_t data, uint8_t strb) {
    addr &= 0xFFFC;
    if (addr == kXlateInval) return (strb & 1) ? (data & ((1u << kNumCtx) - 1)) : 0;
    if (addr >= kCtxBase && addr < kCtxBase + 32 * kNumCtx &&
        ((addr & 0x1F) == kXlate || (addr & 0x1F) == kXlateHi))
      return 1u << ((addr - kCtxBase) / 32);
    return 0;
  }

  // translation table base of a context, bits 39:12
  uint32_t xlate_base(int c) const { return (xlate_hi[c] << 20) | (xlate[c] >> 12); }

  // a fault reported by the slices; the first one after a clear of ERR_STATUS.XLATE is kept
  void fault(int ctx, uint32_t page, int kind) {
    if (!(fault_record >> 31))
      fault_record = 0x80000000u | (static_cast<uint32_t>(kind) << 28) |
                     (static_cast<uint32_t>(ctx) << 24) | (page & 0xFFFFFF);
    err_status |= 1u << kErrXlate;
  }

  uint32_t control, err_status, irq_en, beat_cap, scrub_rate;
  uint32_t way_mask[kNumCtx], weight[kNumCtx], quota[kNumCtx], floor[kNumCtx];
  uint32_t tb_rate[kNumCtx], tb_depth[kNumCtx];
  uint32_t xlate[kNumCtx], xlate_hi[kNumCtx];
  uint32_t fault_record;
  int stats_clear_count = 0;
  DescModel desc;
};

// simulation control
class Bench {
 public:
  explicit Bench(uint32_t seed) : random_(seed) {
    context_.reset(new VerilatedContext);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed));
    context_->fatalOnError(false);
    context_->errorLimit(1000000);
    dut_.reset(new Vdut{context_.get()});
    Vdut* d = dut_.get();
    d->clk = 0;
    d->rst_n = 0;
    d->s_axil_awvalid = 0;
    d->s_axil_wvalid = 0;
    d->s_axil_bready = 0;
    d->s_axil_arvalid = 0;
    d->s_axil_rready = 0;
    d->commit_hold = 0;
    d->refill_valid = 0;
    d->l1_stat_valid = 0;
    d->l2_stat_hit = 0;
    d->l2_stat_miss = 0;
    d->fill_stat_beat = 0;
    d->ctx_blocked = 0;
    d->err_event = 0;
    d->xlate_inval_delay = 0;
    d->xlate_fault_valid = 0;
    d->xlate_walk_valid = 0;
    d->eval();
  }

  ~Bench() { dut_->final(); }

  Vdut* dut() { return dut_.get(); }
  uint64_t cycle() const { return cycle_; }
  void settle() { dut_->eval(); }

  // one rising edge; false when an assertion fired
  bool tick() {
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
    context_->timeInc(1);
    cycle_++;
    // under the error limit a failed assertion only counts, it never sets gotError
    int errors = context_->errorCount();
    bool clean = errors == errors_seen_ && !context_->gotError();
    errors_seen_ = errors;
    if (!clean) {
      context_->gotError(false);
      assertion_failures_++;
    }
    return clean;
  }

  int assertion_failures() const { return assertion_failures_; }
  bool chance(double probability) { return uniform_(random_) < probability; }
  uint32_t below(uint32_t limit) { return limit ? random_() % limit : 0; }
  uint32_t word() { return random_(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdut> dut_;
  std::mt19937 random_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  uint64_t cycle_ = 0;
  int assertion_failures_ = 0;
  int errors_seen_ = 0;
};

// AXI4-Lite master with independent channels
struct WriteTxn {
  uint64_t id = 0;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  bool committed = false;
  uint64_t bcast_cycle = 0;
  bool l1_committed = false;
  uint64_t l1_bcast_cycle = 0;
  bool invalidated = false;
  uint64_t inval_cycle = 0;
};

struct ReadTxn {
  uint64_t id = 0;
  uint16_t addr = 0;
  uint64_t ar_cycle = 0;
};

struct Response {
  bool valid = false;
  uint8_t resp = 0;
  uint32_t data = 0;
};

class AxilMaster {
 public:
  double aw_rate = 1.0, w_rate = 1.0, b_rate = 1.0, ar_rate = 1.0, r_rate = 1.0;

  void clear() {
    aw_queue_.clear();
    w_queue_.clear();
    ar_queue_.clear();
    writes.clear();
    reads.clear();
    aw_active_ = w_active_ = ar_active_ = false;
  }

  uint64_t write(uint16_t addr, uint32_t data, uint8_t strb = 0xF) {
    WriteTxn t;
    t.id = next_id_++;
    t.addr = addr;
    t.data = data;
    t.strb = strb;
    aw_queue_.push_back(t);
    w_queue_.push_back(t);
    writes.push_back(t);
    return t.id;
  }

  uint64_t read(uint16_t addr) {
    ReadTxn t;
    t.id = next_id_++;
    t.addr = addr;
    ar_queue_.push_back(t);
    reads.push_back(t);
    return t.id;
  }

  bool idle() const { return writes.empty() && reads.empty(); }

  void drive(Bench& bench) {
    Vdut* d = bench.dut();
    if (!aw_active_ && !aw_queue_.empty() && bench.chance(aw_rate)) {
      aw_active_ = true;
      aw_ = aw_queue_.front();
      aw_queue_.pop_front();
    }
    if (!w_active_ && !w_queue_.empty() && bench.chance(w_rate)) {
      w_active_ = true;
      w_ = w_queue_.front();
      w_queue_.pop_front();
    }
    if (!ar_active_ && !ar_queue_.empty() && bench.chance(ar_rate)) {
      ar_active_ = true;
      ar_ = ar_queue_.front();
      ar_queue_.pop_front();
    }
    d->s_axil_awvalid = aw_active_;
    d->s_axil_awaddr = aw_active_ ? aw_.addr : static_cast<uint16_t>(bench.word());
    d->s_axil_wvalid = w_active_;
    d->s_axil_wdata = w_active_ ? w_.data : bench.word();
    d->s_axil_wstrb = w_active_ ? w_.strb : (bench.word() & 0xF);
    d->s_axil_arvalid = ar_active_;
    d->s_axil_araddr = ar_active_ ? ar_.addr : static_cast<uint16_t>(bench.word());
    d->s_axil_bready = bench.chance(b_rate);
    d->s_axil_rready = bench.chance(r_rate);
  }

  // after settle, before the edge
  void sample(Bench& bench, Response& b, Response& r) {
    Vdut* d = bench.dut();
    if (d->s_axil_awvalid && d->s_axil_awready) aw_active_ = false;
    if (d->s_axil_wvalid && d->s_axil_wready) w_active_ = false;
    if (d->s_axil_arvalid && d->s_axil_arready) {
      ar_active_ = false;
      for (auto& t : reads)
        if (t.id == ar_.id) t.ar_cycle = bench.cycle();
    }
    b.valid = d->s_axil_bvalid && d->s_axil_bready;
    b.resp = d->s_axil_bresp;
    r.valid = d->s_axil_rvalid && d->s_axil_rready;
    r.resp = d->s_axil_rresp;
    r.data = d->s_axil_rdata;
  }

  bool aw_waiting() const { return aw_active_; }
  bool w_waiting() const { return w_active_; }

  std::deque<WriteTxn> writes;
  std::deque<ReadTxn> reads;

 private:
  std::deque<WriteTxn> aw_queue_, w_queue_;
  std::deque<ReadTxn> ar_queue_;
  bool aw_active_ = false, w_active_ = false, ar_active_ = false;
  WriteTxn aw_, w_;
  ReadTxn ar_;
  uint64_t next_id_ = 1;
};

class Tally {
 public:
  void record(const std::string& name, bool ok, const std::string& detail) {
    if (ok) {
      passed_++;
      std::printf("PASS %s\n", name.c_str());
    } else {
      failed_++;
      std::printf("FAIL %s: %s\n", name.c_str(), detail.c_str());
    }
    std::fflush(stdout);
  }
  int finish() const {
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return (failed_ == 0 && passed_ > 0) ? 0 : 1;
  }

 private:
  int passed_ = 0;
  int failed_ = 0;
};

inline std::string hex(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%llx", static_cast<unsigned long long>(value));
  return buffer;
}

}  // namespace desc
