#include <algorithm>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "harness.h"
#include "packets.h"
#include "report.h"

// reduced builds pass their sizes, the defaults are the shipped ones
#ifndef XBAR_NUM_L1
#define XBAR_NUM_L1 8
#endif
#ifndef XBAR_NUM_SLICE
#define XBAR_NUM_SLICE 4
#endif

static const int kL1 = XBAR_NUM_L1;
static const int kSlice = XBAR_NUM_SLICE;
static const int kCtx = 8;
static const int kReqW = packet::kReqBits;
static const int kFillW = packet::kFillBits;
static const int kWords = packet::kFillWords;
static const uint64_t kWatchdog = 400000;

using packet::Field;
using packet::kFillL1;
using packet::kReqClear;
using packet::kReqCtx;
using packet::kReqL1;
using packet::kReqTile;

// the fill payload carries a 32-bit tag in its first data bits
static const Field kFillTag{packet::kFillDataLsb, 32};

// the crossbar may still deliver this many requests of a context after its block rises
static const int kBlockLag = 2;

struct Packet {
  uint32_t word[kWords] = {};

  void set(Field field, uint64_t value) { packet::pack(word, field, value); }
  uint64_t get(Field field) const { return packet::unpack(word, field); }

  bool same(const Packet& other, int width) const {
    for (int bit = 0; bit < width; bit++) {
      bool a = (word[bit / 32] >> (bit % 32)) & 1u;
      bool b = (other.word[bit / 32] >> (bit % 32)) & 1u;
      if (a != b) return false;
    }
    return true;
  }
};

// slice = xor of the sixteen 2-bit groups of tile address bits 39:8, low bits with fewer slices
static int slice_of_tile(uint32_t tile) {
  uint32_t hash = 0;
  for (int group = 0; group < 16; group++) hash ^= (tile >> (2 * group)) & 3u;
  return static_cast<int>(hash & (kSlice - 1));
}

struct Expected {
  Packet packet;
  int source;
  int target;
  int ctx;
  uint32_t order;
};

struct Traffic {
  double request_rate = 0.5;
  double fill_rate = 0.5;
  double req_ready_rate = 1.0;
  double fill_ready_rate = 1.0;
  double block_toggle_rate = 0.0;
  bool generate = true;
  int fixed_slice = -1;      // every request to this slice
  bool slice_by_l1 = false;  // l1 k sends to slice k mod 4
  bool l1_owns_ctx = false;  // l1 k issues only context k
  int fill_pattern = 0;      // 0 random l1, 1 two l1s per slice, 2 every slice to l1 3
};

class XbarBench {
 public:
  explicit XbarBench(uint32_t seed) : bench_(seed) {}

  Bench& bench() { return bench_; }

  void reset(int clocks) {
    Vdut* dut = bench_.dut();
    dut->rst_n = 0;
    dut->s_req_valid = 0;
    dut->m_req_ready = 0;
    dut->s_fill_valid = 0;
    dut->m_fill_ready = 0;
    dut->s_ctx_blocked = 0;
    for (int i = 0; i < clocks; i++) {
      bench_.settle();
      if (dut->s_req_ready || dut->m_req_valid || dut->s_fill_ready || dut->m_fill_valid) {
        if (i > 0) reset_outputs_quiet_ = false;
      }
      bench_.tick();
    }
    dut->rst_n = 1;
    for (int k = 0; k < kL1; k++) req_pending_[k] = false;
    for (int p = 0; p < kSlice; p++) fill_pending_[p] = false;
    requests_.clear();
    fills_.clear();
    std::memset(last_req_order_, 0, sizeof(last_req_order_));
    std::memset(last_fill_order_, 0, sizeof(last_fill_order_));
    std::memset(late_, 0, sizeof(late_));
    blocked_ = 0;
  }

  void set_weights(const int* weight) {
    uint32_t packed = 0;
    for (int c = 0; c < kCtx; c++) packed |= static_cast<uint32_t>(weight[c] & 15) << (4 * c);
    bench_.dut()->cfg_weight = packed;
  }

  void clear_counts() {
    std::memset(req_delivered_, 0, sizeof(req_delivered_));
    std::memset(ctx_delivered_, 0, sizeof(ctx_delivered_));
    std::memset(fill_delivered_, 0, sizeof(fill_delivered_));
    std::memset(l1_filled_, 0, sizeof(l1_filled_));
    max_ctx_gap_ = 0;
    last_ctx_delivery_ = bench_.cycle();
  }

  // one clock of traffic, false on a scoreboard or assertion failure
  bool step(const Traffic& traffic) {
    Vdut* dut = bench_.dut();

    for (int k = 0; k < kL1; k++) {
      if (!req_pending_[k] && traffic.generate && bench_.chance(traffic.request_rate)) new_request(k, traffic);
      put_bits(dut->s_req_data, k * kReqW, kReqW, req_packet_[k].word);
    }
    for (int p = 0; p < kSlice; p++) {
      if (!fill_pending_[p] && traffic.generate && bench_.chance(traffic.fill_rate)) new_fill(p, traffic);
      put_bits(dut->s_fill_data, p * kFillW, kFillW, fill_packet_[p].word);
    }

    uint32_t req_valid = 0;
    for (int k = 0; k < kL1; k++) req_valid |= req_pending_[k] ? (1u << k) : 0u;
    uint32_t fill_valid = 0;
    for (int p = 0; p < kSlice; p++) fill_valid |= fill_pending_[p] ? (1u << p) : 0u;
    uint32_t req_ready = 0;
    for (int p = 0; p < kSlice; p++) req_ready |= bench_.chance(traffic.req_ready_rate) ? (1u << p) : 0u;
    uint32_t fill_ready = 0;
    for (int k = 0; k < kL1; k++) fill_ready |= bench_.chance(traffic.fill_ready_rate) ? (1u << k) : 0u;
    for (int bit = 0; bit < kSlice * kCtx; bit++) {
      if (bench_.chance(traffic.block_toggle_rate)) blocked_ ^= 1u << bit;
    }

    dut->s_req_valid = req_valid;
    dut->s_fill_valid = fill_valid;
    dut->m_req_ready = req_ready;
    dut->m_fill_ready = fill_ready;
    dut->s_ctx_blocked = blocked_;
    bench_.settle();

    // requests accepted and delivered
    uint32_t req_taken = dut->s_req_valid & dut->s_req_ready;
    uint32_t fill_taken = dut->s_fill_valid & dut->s_fill_ready;
    bool ok = true;
    for (int p = 0; p < kSlice; p++) {
      for (int c = 0; c < kCtx; c++) {
        if (!((blocked_ >> (p * kCtx + c)) & 1u)) late_[p][c] = 0;
      }
      if ((dut->m_req_valid >> p) & (dut->m_req_ready >> p) & 1u) ok &= deliver_request(p);
    }
    for (int k = 0; k < kL1; k++) {
      if ((dut->m_fill_valid >> k) & (dut->m_fill_ready >> k) & 1u) ok &= deliver_fill(k);
    }

    if (!bench_.tick()) {
      fail("assertion failed at cycle " + std::to_string(bench_.cycle()));
      ok = false;
    }

    for (int k = 0; k < kL1; k++) {
      if ((req_taken >> k) & 1u) req_pending_[k] = false;
    }
    for (int p = 0; p < kSlice; p++) {
      if ((fill_taken >> p) & 1u) fill_pending_[p] = false;
    }
    return ok;
  }

  bool drain(Traffic traffic, uint64_t limit) {
    traffic.generate = false;
    traffic.block_toggle_rate = 0.0;
    blocked_ = 0;
    for (uint64_t i = 0; i < limit; i++) {
      if (!step(traffic)) return false;
      if (requests_.empty() && fills_.empty() && !any_pending()) return true;
    }
    fail("drain left " + std::to_string(requests_.size()) + " requests and " + std::to_string(fills_.size()) +
         " fills");
    return false;
  }

  bool any_pending() const {
    for (int k = 0; k < kL1; k++) {
      if (req_pending_[k]) return true;
    }
    for (int p = 0; p < kSlice; p++) {
      if (fill_pending_[p]) return true;
    }
    return false;
  }

  void fail(const std::string& text) { failures_.add(text); }
  std::string take_error() { return failures_.take(); }

  bool reset_outputs_quiet() const { return reset_outputs_quiet_; }
  uint64_t req_delivered(int p) const { return req_delivered_[p]; }
  uint64_t ctx_delivered(int c) const { return ctx_delivered_[c]; }
  uint64_t fill_delivered(int p) const { return fill_delivered_[p]; }

  // the least busy slice over a window, in transfers per clock
  double worst_slice_requests(uint64_t window) const { return worst_slice(req_delivered_, window); }
  double worst_slice_fills(uint64_t window) const { return worst_slice(fill_delivered_, window); }
  uint64_t l1_filled(int k) const { return l1_filled_[k]; }
  uint64_t max_ctx_gap() const { return max_ctx_gap_; }
  uint64_t requests_seen() const { return request_count_; }
  uint64_t fills_seen() const { return fill_count_; }

 private:
  static double worst_slice(const uint64_t (&delivered)[kSlice], uint64_t window) {
    double worst = 1.0;
    for (int p = 0; p < kSlice; p++) worst = std::min(worst, delivered[p] / double(window));
    return worst;
  }

  void new_request(int k, const Traffic& traffic) {
    Packet& packet = req_packet_[k];
    for (int w = 0; w < kWords; w++) packet.word[w] = bench_.word();
    uint32_t order = ++req_order_[k];
    uint32_t tag = (static_cast<uint32_t>(k) << 24) | (order & 0xffffff);
    int ctx = traffic.l1_owns_ctx ? k : static_cast<int>(bench_.below(kCtx));
    uint32_t tile = bench_.word();
    int wanted = traffic.slice_by_l1 ? (k % kSlice) : traffic.fixed_slice;
    if (wanted >= 0) {
      // fix the lowest group so the hash lands on the wanted slice
      int rest = slice_of_tile(tile & ~3u);
      tile = (tile & ~3u) | static_cast<uint32_t>(rest ^ wanted);
    }
    packet.set(kReqL1, static_cast<uint64_t>(k));
    packet.set(kReqCtx, static_cast<uint64_t>(ctx));
    packet.set(kReqClear, tag);
    packet.set(kReqTile, tile);
    Expected expected;
    expected.packet = packet;
    expected.source = k;
    expected.target = slice_of_tile(tile);
    expected.ctx = ctx;
    expected.order = order;
    requests_[tag] = expected;
    req_pending_[k] = true;
    request_count_++;
  }

  void new_fill(int p, const Traffic& traffic) {
    Packet& packet = fill_packet_[p];
    for (int w = 0; w < kWords; w++) packet.word[w] = bench_.word();
    uint32_t order = ++fill_order_[p];
    uint32_t tag = (static_cast<uint32_t>(p) << 24) | (order & 0xffffff);
    int target;
    if (traffic.fill_pattern == 1) {
      target = 2 * p + static_cast<int>(order & 1u);
    } else if (traffic.fill_pattern == 2) {
      target = 3;
    } else {
      target = static_cast<int>(bench_.below(kL1));
    }
    packet.set(kFillL1, static_cast<uint64_t>(target));
    packet.set(kFillTag, tag);
    Expected expected;
    expected.packet = packet;
    expected.source = p;
    expected.target = target;
    expected.ctx = 0;
    expected.order = order;
    fills_[tag] = expected;
    fill_pending_[p] = true;
    fill_count_++;
  }

  bool deliver_request(int p) {
    Packet seen;
    get_bits(bench_.dut()->m_req_data, p * kReqW, kReqW, seen.word);
    uint32_t tag = static_cast<uint32_t>(seen.get(kReqClear));
    auto found = requests_.find(tag);
    if (found == requests_.end()) {
      fail("slice " + std::to_string(p) + " got an unknown or repeated request, tag " + std::to_string(tag));
      return false;
    }
    const Expected& expected = found->second;
    if (expected.target != p) {
      fail("request tag " + std::to_string(tag) + " reached slice " + std::to_string(p) + ", expected " +
           std::to_string(expected.target));
      return false;
    }
    if (!seen.same(expected.packet, kReqW)) {
      fail("request tag " + std::to_string(tag) + " corrupted");
      return false;
    }
    uint32_t& last = last_req_order_[expected.source][p][expected.ctx];
    if (expected.order <= last) {
      fail("request tag " + std::to_string(tag) + " overtook an older request of its l1, slice and context");
      return false;
    }
    last = expected.order;
    if ((blocked_ >> (p * kCtx + expected.ctx)) & 1u) {
      if (++late_[p][expected.ctx] > kBlockLag) {
        fail("context " + std::to_string(expected.ctx) + " kept flowing into blocked slice " + std::to_string(p));
        return false;
      }
    }
    if (expected.ctx == 0) {
      max_ctx_gap_ = std::max(max_ctx_gap_, bench_.cycle() - last_ctx_delivery_);
      last_ctx_delivery_ = bench_.cycle();
    }
    req_delivered_[p]++;
    ctx_delivered_[expected.ctx]++;
    requests_.erase(found);
    return true;
  }

  bool deliver_fill(int k) {
    Packet seen;
    get_bits(bench_.dut()->m_fill_data, k * kFillW, kFillW, seen.word);
    uint32_t tag = static_cast<uint32_t>(seen.get(kFillTag));
    auto found = fills_.find(tag);
    if (found == fills_.end()) {
      fail("l1 " + std::to_string(k) + " got an unknown or repeated fill, tag " + std::to_string(tag));
      return false;
    }
    const Expected& expected = found->second;
    if (expected.target != k) {
      fail("fill tag " + std::to_string(tag) + " reached l1 " + std::to_string(k));
      return false;
    }
    if (!seen.same(expected.packet, kFillW)) {
      fail("fill tag " + std::to_string(tag) + " corrupted");
      return false;
    }
    uint32_t& last = last_fill_order_[expected.source][k];
    if (expected.order <= last) {
      fail("fill tag " + std::to_string(tag) + " overtook an older fill of its slice");
      return false;
    }
    last = expected.order;
    fill_delivered_[expected.source]++;
    l1_filled_[k]++;
    fills_.erase(found);
    return true;
  }

  Bench bench_;
  Failures failures_;
  bool reset_outputs_quiet_ = true;
  bool req_pending_[kL1] = {};
  bool fill_pending_[kSlice] = {};
  Packet req_packet_[kL1];
  Packet fill_packet_[kSlice];
  uint32_t req_order_[kL1] = {};
  uint32_t fill_order_[kSlice] = {};
  uint32_t last_req_order_[kL1][kSlice][kCtx] = {};
  uint32_t last_fill_order_[kSlice][kL1] = {};
  int late_[kSlice][kCtx] = {};
  uint32_t blocked_ = 0;
  std::map<uint32_t, Expected> requests_;
  std::map<uint32_t, Expected> fills_;
  uint64_t req_delivered_[kSlice] = {};
  uint64_t ctx_delivered_[kCtx] = {};
  uint64_t fill_delivered_[kSlice] = {};
  uint64_t l1_filled_[kL1] = {};
  uint64_t max_ctx_gap_ = 0;
  uint64_t last_ctx_delivery_ = 0;
  uint64_t request_count_ = 0;
  uint64_t fill_count_ = 0;
};

// a warm-up, then a window of clocks counted from zero
static bool measure(XbarBench& xbar, const Traffic& traffic, uint64_t warm_up, uint64_t window) {
  bool ok = run_clocks(xbar, warm_up, kWatchdog, traffic);
  xbar.clear_counts();
  return ok && run_clocks(xbar, window, kWatchdog, traffic);
}

// the least busy slice of a window, taking requests or, when fills are offered, fills
static void slice_throughput(XbarBench& xbar, Tally& tally, const Traffic& traffic, uint64_t window, double floor,
                             const std::string& name, const char* label) {
  xbar.reset(2);
  bool ok = measure(xbar, traffic, 500, window);
  double worst = traffic.fill_rate > 0.0 ? xbar.worst_slice_fills(window) : xbar.worst_slice_requests(window);
  ok = ok && xbar.drain(traffic, 2000);
  tally.record(name, ok && worst >= floor, "worst slice " + std::to_string(worst) + " " + xbar.take_error());
  std::printf("%s, worst slice %.3f per clock\n", label, worst);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = seed_argument(argc, argv, 0x5eed0004u);
  Tally tally;
  XbarBench xbar(seed);
  int weights[kCtx];

  // random traffic with backpressure and blocking
  for (int c = 0; c < kCtx; c++) weights[c] = 1 + static_cast<int>(xbar.bench().below(15));
  xbar.set_weights(weights);
  xbar.reset(4);
  tally.record("outputs quiet in reset", xbar.reset_outputs_quiet(), "a valid or ready output was high in reset");
  {
    Traffic traffic;
    traffic.request_rate = 0.6;
    traffic.fill_rate = 0.6;
    traffic.req_ready_rate = 0.8;
    traffic.fill_ready_rate = 0.7;
    traffic.block_toggle_rate = 0.01;
    bool ok = run_clocks(xbar, 30000, kWatchdog, traffic) && xbar.drain(traffic, 5000);
    uint64_t delivered = 0;
    for (int p = 0; p < kSlice; p++) delivered += xbar.req_delivered(p);
    if (ok && delivered != xbar.requests_seen()) {
      xbar.fail(std::to_string(delivered) + " of " + std::to_string(xbar.requests_seen()) + " requests delivered");
      ok = false;
    }
    tally.record("random requests and fills delivered exactly once", ok, xbar.take_error());
  }

  // every slice takes one request per clock from two l1s each
  {
    for (int c = 0; c < kCtx; c++) weights[c] = 1;
    xbar.set_weights(weights);
    Traffic traffic;
    traffic.request_rate = 1.0;
    traffic.fill_rate = 0.0;
    traffic.slice_by_l1 = true;
    slice_throughput(xbar, tally, traffic, 4000, 0.99, "request throughput per slice >= 0.99",
                     "request throughput, two l1s per slice");
  }

  // random slices below saturation are carried at the offered rate
  {
    xbar.reset(2);
    Traffic traffic;
    traffic.request_rate = 0.45;
    traffic.fill_rate = 0.0;
    bool ok = measure(xbar, traffic, 500, 8000);
    uint64_t total = 0;
    for (int p = 0; p < kSlice; p++) total += xbar.req_delivered(p);
    double rate = total / 8000.0 / kL1;
    ok = ok && xbar.drain(traffic, 2000);
    tally.record("random load of 0.45 per l1 carried", ok && rate >= 0.43,
                 "carried " + std::to_string(rate) + " " + xbar.take_error());
    std::printf("random load 0.45 per l1, carried %.3f\n", rate);
  }

  // random slices, every l1 missing every clock
  {
    Traffic traffic;
    traffic.request_rate = 1.0;
    traffic.fill_rate = 0.0;
    slice_throughput(xbar, tally, traffic, 8000, 0.9, "saturated random requests keep slices >= 0.9 busy",
                     "request throughput, random saturated");
  }

  // every slice offers one fill per clock to disjoint l1s
  {
    Traffic traffic;
    traffic.request_rate = 0.0;
    traffic.fill_rate = 1.0;
    traffic.fill_pattern = 1;
    slice_throughput(xbar, tally, traffic, 4000, 0.95, "fill throughput per slice >= 0.95", "fill throughput");
  }

  // one l1 takes a fill every clock from four slices
  if (kSlice > 1 && kL1 > 3) {
    xbar.reset(2);
    Traffic traffic;
    traffic.request_rate = 0.0;
    traffic.fill_rate = 1.0;
    traffic.fill_pattern = 2;
    bool ok = measure(xbar, traffic, 500, 4000);
    double rate = xbar.l1_filled(3) / 4000.0;
    uint64_t low = xbar.fill_delivered(0);
    uint64_t high = xbar.fill_delivered(0);
    for (int p = 1; p < kSlice; p++) {
      low = std::min(low, xbar.fill_delivered(p));
      high = std::max(high, xbar.fill_delivered(p));
    }
    ok = ok && xbar.drain(traffic, 2000);
    tally.record("one l1 takes one fill per clock", ok && rate >= 0.95,
                 "rate " + std::to_string(rate) + " " + xbar.take_error());
    tally.record("slices share one l1 evenly", high - low <= 2,
                 "slice fills between " + std::to_string(low) + " and " + std::to_string(high));
  }

  // weights 1 to 8 into one slice, one l1 per context
  if (kL1 >= kCtx) {
    for (int c = 0; c < kCtx; c++) weights[c] = c + 1;
    xbar.set_weights(weights);
    xbar.reset(2);
    Traffic traffic;
    traffic.request_rate = 1.0;
    traffic.fill_rate = 0.0;
    traffic.fixed_slice = 0;
    traffic.l1_owns_ctx = true;
    const uint64_t window = 7200;
    bool ok = measure(xbar, traffic, 400, window);
    uint64_t total = 0;
    for (int c = 0; c < kCtx; c++) total += xbar.ctx_delivered(c);
    double worst_error = 0.0;
    for (int c = 0; c < kCtx; c++) {
      double share = static_cast<double>(xbar.ctx_delivered(c)) / static_cast<double>(total);
      double expected = (c + 1) / 36.0;
      worst_error = std::max(worst_error, std::abs(share - expected) / expected);
    }
    uint64_t gap = xbar.max_ctx_gap();
    ok = ok && xbar.drain(traffic, 4000);
    tally.record("weighted shares within 2%", ok && worst_error <= 0.02 && total >= window * 95 / 100,
                 "worst relative error " + std::to_string(worst_error) + " total " + std::to_string(total) + " " +
                     xbar.take_error());
    // the weight-1 context waits at most the other weights (35) plus one clock
    tally.record("weight-1 context served within 36 clocks", gap <= 36, "gap " + std::to_string(gap));
    std::printf("weights 1..8: worst share error %.4f, weight-1 gap %llu clocks\n", worst_error,
                static_cast<unsigned long long>(gap));
  }

  // reset in mid-traffic, then traffic again
  {
    for (int c = 0; c < kCtx; c++) weights[c] = 1 + static_cast<int>(xbar.bench().below(15));
    xbar.set_weights(weights);
    Traffic traffic;
    traffic.request_rate = 0.7;
    traffic.fill_rate = 0.7;
    traffic.req_ready_rate = 0.5;
    traffic.fill_ready_rate = 0.5;
    traffic.block_toggle_rate = 0.02;
    bool ok = run_clocks(xbar, 3000, kWatchdog, traffic);
    xbar.reset(3);
    ok = ok && run_clocks(xbar, 5000, kWatchdog, traffic) && xbar.drain(traffic, 5000);
    tally.record("traffic after a mid-traffic reset", ok && xbar.reset_outputs_quiet(), xbar.take_error());
  }

  std::printf("requests %llu, fills %llu, cycles %llu\n", static_cast<unsigned long long>(xbar.requests_seen()),
              static_cast<unsigned long long>(xbar.fills_seen()),
              static_cast<unsigned long long>(xbar.bench().cycle()));
  return tally.finish();
}
