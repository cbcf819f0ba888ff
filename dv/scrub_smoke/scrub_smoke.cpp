#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "../common/harness.h"

namespace {

constexpr int kL1s = 8;
constexpr int kL1Lines = 256;
constexpr int kSlots = 1024;
constexpr int kSteps = 2048;
constexpr int kGapClocks = 8;
constexpr uint64_t kInitLimit = 4096;

// clocks that a number of steps take at a rate, from the interface specification
double step_clocks(int steps, uint32_t rate) { return steps * 256.0 / rate; }

bool close_to(uint64_t measured, double expected) {
  double slack = expected * 0.01 + 4.0;
  return measured + slack >= expected && measured <= expected + slack;
}

class Smoke {
 public:
  explicit Smoke(uint32_t seed) : bench_(seed) {}

  int run() {
    order_test();
    for (uint32_t rate : {16u, 100u, 256u}) pace_test(rate);
    hold_test();
    return tally_.finish();
  }

 private:
  Bench bench_;
  Tally tally_;
  bool clean_ = true;
  std::vector<std::vector<uint32_t>> swept_ = std::vector<std::vector<uint32_t>>(kL1s);
  int invalidates_ = 0;
  uint32_t old_misses_ = 0;

  void idle_inputs(uint32_t rate) {
    Vdut* dut = bench_.dut();
    dut->enable = 0;
    dut->cfg_scrub_rate = rate;
    dut->pending_valid = 0;
    dut->pending_slot = 0;
    dut->pending_version = 0;
    dut->commit_done = 0;
    dut->commit_slot = 0;
    dut->commit_version = 0;
    dut->epoch_pending = 0;
    dut->s_l1_sweep_rsp_valid = 0;
    dut->s_l1_sweep_rsp_tag_valid = 0;
    for (int w = 0; w < 3; w++) dut->s_l1_sweep_rsp_slot[w] = 0;
    dut->s_l1_sweep_rsp_version = 0;
    dut->s_slice_sweep_ready = 0xF;
  }

  // every l1 answers its sweep request in the next clock with no line resident
  void step() {
    Vdut* dut = bench_.dut();
    bench_.settle();
    uint32_t requests = dut->m_l1_sweep_valid;
    for (int l1 = 0; l1 < kL1s; l1++) {
      if ((requests >> l1) & 1) swept_[l1].push_back(dut->m_l1_sweep_line);
    }
    if (dut->m_l1_inv_valid) invalidates_++;
    if (!bench_.tick()) clean_ = false;
    dut->s_l1_sweep_rsp_valid = requests;
    dut->epoch_pending = old_misses_;
  }

  // a version write as the descriptor table presents it, shown on pending_valid until the hold
  // falls and acknowledged two clocks after its commit read, with the clocks it was held returned
  uint64_t write_version(uint32_t slot, uint32_t version, uint64_t limit, uint64_t miss_clocks = 0,
                         uint32_t miss_bits = 0) {
    Vdut* dut = bench_.dut();
    dut->pending_valid = 1;
    dut->pending_slot = slot;
    dut->pending_version = version;
    uint64_t begin = bench_.cycle();
    old_misses_ = miss_bits;
    while (bench_.cycle() - begin < limit) {
      if (bench_.cycle() - begin >= miss_clocks) old_misses_ = 0;
      bench_.settle();
      if (!dut->commit_hold) break;
      step();
    }
    uint64_t held = bench_.cycle() - begin;
    step();
    dut->pending_valid = 0;
    step();
    step();
    dut->commit_done = 1;
    dut->commit_slot = slot;
    dut->commit_version = version;
    step();
    dut->commit_done = 0;
    step();
    return held;
  }

  bool start(uint32_t rate) {
    Vdut* dut = bench_.dut();
    idle_inputs(rate);
    dut->rst_n = 0;
    for (int i = 0; i < 4; i++) step();
    dut->rst_n = 1;
    uint64_t begin = bench_.cycle();
    while (!dut->init_done && bench_.cycle() - begin < kInitLimit) step();
    clean_ = true;
    invalidates_ = 0;
    for (auto& lines : swept_) lines.clear();
    dut->enable = 1;
    return dut->init_done;
  }

  // the next sweep step taken by the slices, its index and the clock it was taken in
  bool next_sweep(uint64_t limit, uint32_t* index, uint64_t* clock) {
    Vdut* dut = bench_.dut();
    uint64_t begin = bench_.cycle();
    while (bench_.cycle() - begin < limit) {
      bench_.settle();
      bool taken = dut->m_slice_sweep_valid == 0xF;
      *index = dut->m_slice_sweep_index;
      *clock = bench_.cycle();
      step();
      if (taken) return true;
    }
    return false;
  }

  void finish_case(const std::string& name, bool ok, const std::string& detail) {
    std::string message = detail;
    if (!clean_) message += "; assertion failed";
    if (invalidates_) message += "; " + std::to_string(invalidates_) + " invalidates without a resident line";
    tally_.record(name, ok && clean_ && invalidates_ == 0, message);
  }

  // one pass at full rate visits every index once in order, and every l1 line once
  void order_test() {
    if (!start(256)) {
      finish_case("sweep_order", false, "init_done never rose");
      return;
    }
    std::string detail;
    uint32_t index = 0;
    uint64_t clock = 0;
    for (uint32_t expected = 0; expected < kSteps; expected++) {
      if (!next_sweep(4 * kSteps, &index, &clock)) {
        detail = "no sweep step after index " + std::to_string(expected);
        break;
      }
      if (index != expected && detail.empty()) {
        detail = "index " + std::to_string(index) + " taken where " + std::to_string(expected) + " was due";
      }
    }
    for (int i = 0; i < 4; i++) step();
    for (int l1 = 0; l1 < kL1s && detail.empty(); l1++) {
      const std::vector<uint32_t>& lines = swept_[l1];
      bool in_order = lines.size() == kL1Lines;
      for (size_t line = 0; in_order && line < lines.size(); line++) in_order = lines[line] == line;
      if (!in_order) {
        detail = "L1 " + std::to_string(l1) + " swept " + std::to_string(lines.size()) + " lines, not 0 to 255 in order";
      }
    }
    finish_case("sweep_order", detail.empty(), detail);
  }

  // a slot committed at 0 and at 1, then written back to 0 at the shortest spacing, is held until
  // the interval is closed and the miss outstanding at the hold has returned. The interval then
  // runs from 1 round to 0, and only a write of 0 itself passes without a hold.
  void hold_test() {
    Vdut* dut = bench_.dut();
    if (!start(16)) {
      finish_case("hold_release", false, "init_done never rose");
      return;
    }
    const uint32_t slot = 5;
    const uint64_t miss_clocks = 9000;
    uint64_t first = write_version(slot, 0, 64);
    uint64_t second = write_version(slot, 1, 64);
    uint32_t epoch_before = dut->epoch;
    // L1 3 has a miss of the epoch in force when the write is held
    uint32_t miss_bit = 1u << (2 * 3 + epoch_before);
    uint64_t held = write_version(slot, 0, 20000, miss_clocks, miss_bit);
    bool flipped = dut->epoch != epoch_before;
    uint64_t after = write_version(slot, 0, 64);
    char detail[200];
    std::snprintf(detail, sizeof detail,
                  "held %llu, %llu, %llu and %llu clocks; expected at most 4, 4, then %llu to %llu, then at most 4",
                  static_cast<unsigned long long>(first), static_cast<unsigned long long>(second),
                  static_cast<unsigned long long>(held), static_cast<unsigned long long>(after),
                  static_cast<unsigned long long>(miss_clocks), static_cast<unsigned long long>(miss_clocks + 8));
    std::printf("hold: %s\n", detail);
    bool ok = first <= 4 && second <= 4 && held >= miss_clocks && held <= miss_clocks + 8 && flipped && after <= 4;
    finish_case("hold_release", ok, std::string(detail) + (flipped ? "" : ", epoch did not flip"));
  }

  // SCRUB_RATE steps per 256 clocks through the walk and the sweep, and a gap of 8 clocks
  void pace_test(uint32_t rate) {
    std::string name = "pace_rate_" + std::to_string(rate);
    if (!start(rate)) {
      finish_case(name, false, "init_done never rose");
      return;
    }
    uint64_t limit = 4 * static_cast<uint64_t>(step_clocks(kSlots + kSteps, rate)) + 64;
    uint64_t begin = bench_.cycle();
    uint32_t index = 0;
    uint64_t first = 0;
    uint64_t last = 0;
    uint64_t next = 0;
    bool seen = next_sweep(limit, &index, &first) && index == 0;
    for (int i = 1; seen && i < kSteps; i++) seen = next_sweep(limit, &index, &last);
    seen = seen && index == kSteps - 1 && next_sweep(limit, &index, &next) && index == 0;
    if (!seen) {
      finish_case(name, false, "pass incomplete, last index " + std::to_string(index));
      return;
    }
    double walk = step_clocks(kSlots, rate);
    double sweep = step_clocks(kSteps - 1, rate);
    double again = step_clocks(kSlots, rate) + kGapClocks;
    char detail[160];
    std::snprintf(detail, sizeof detail, "walk %llu clocks (%.0f), sweep %llu (%.0f), gap and walk %llu (%.0f)",
                  static_cast<unsigned long long>(first - begin), walk, static_cast<unsigned long long>(last - first),
                  sweep, static_cast<unsigned long long>(next - last), again);
    std::printf("rate %u: %s\n", rate, detail);
    finish_case(name, close_to(first - begin, walk) && close_to(last - first, sweep) && close_to(next - last, again),
                detail);
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Smoke smoke(20261220u);
  return smoke.run();
}
