#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "../common/harness.h"
#include "../common/report.h"

namespace {

constexpr int kLanes = 4;
constexpr int kLines = 256;
constexpr int kSectors = 2 * kLines;
constexpr int kMissIds = 32;
constexpr int kSectorWords = 16;
constexpr uint64_t kWatchdog = 400000;

enum SectorState { kInvalid, kPending, kValid, kErrored };

uint32_t pattern(int line, int half, uint32_t generation, int word) {
  uint32_t value = 0x9e3779b9u * static_cast<uint32_t>(line * 2 + half + 1);
  value ^= generation * 0x85ebca6bu;
  value ^= static_cast<uint32_t>(word) * 0xc2b2ae35u;
  value ^= value >> 15;
  value *= 0x2c1b3c6du;
  value ^= value >> 13;
  return value;
}

int bank_of(int line) { return line >> 6; }

struct Quad {
  uint8_t lane_valid = 0;
  uint8_t lane_error = 0;
  uint8_t lane_half = 0;
  int line[kLanes] = {0, 0, 0, 0};
  uint32_t generation[kLanes] = {0, 0, 0, 0};
  uint8_t expect_error = 0;
  uint64_t push_cycle = 0;
};

struct Miss {
  int id;
  int line;
  int half;
  bool error;
  uint64_t ready_cycle;
};

// lane choices of one quad: line, half and whether the line is new
struct LanePlan {
  bool valid = false;
  bool desc_error = false;
  int line = 0;
  int half = 0;
};

class Smoke {
 public:
  explicit Smoke(uint32_t seed) : bench_(seed) {}

  Vdut* dut() { return bench_.dut(); }

  void reset() {
    Vdut* d = dut();
    d->rst_n = 0;
    d->enable = 0;
    clear_inputs();
    for (int i = 0; i < 4; i++) step();
    d->rst_n = 1;
    for (int i = 0; i < 4 && !d->init_done; i++) step();
    d->enable = d->init_done;
    step();
    for (int line = 0; line < kLines; line++) {
      generation_[line] = 0;
      refs_[line] = 0;
      hit_ok_[line] = false;
      allocated_[line] = false;
    }
    for (int sector = 0; sector < kSectors; sector++) {
      state_[sector] = kInvalid;
      will_error_[sector] = false;
    }
    free_ids_.clear();
    for (int id = 0; id < kMissIds; id++) free_ids_.push_back(id);
    outstanding_.clear();
    expected_.clear();
    retire_expected_.clear();
    line_actions_.clear();
    miss_actions_.clear();
    push_pending_ = false;
    fill_pending_ = false;
    to_plan_ = 0;
    responses_ = 0;
  }

  // knobs of the traffic generator
  double rsp_ready_chance = 1.0;
  double fill_chance = 1.0;
  double fill_error_chance = 0.0;
  double desc_error_chance = 0.0;
  double empty_quad_chance = 0.0;
  double reuse_chance = 1.0;
  int min_latency = 1;
  int max_latency = 1;

  void fill_latency(int low, int high) {
    min_latency = low;
    max_latency = high;
  }
  int conflict_mode = 0;
  // when nonzero, every response must come this many clocks after its push, or after the
  // last fill taken while it waited
  uint64_t hit_response_clocks = 0;
  uint64_t fill_response_clocks = 0;

  bool failed() const { return !failures_.ok(); }
  const std::string& why() const { return failures_.first(); }
  uint64_t responses() const { return responses_; }
  uint64_t cycle() const { return bench_.cycle(); }

  // warm a group of lines with valid sectors through the ordinary miss path
  bool warm(int lines_per_bank) {
    for (int bank = 0; bank < 4; bank++) {
      for (int row = 0; row < lines_per_bank; row++) {
        int line = bank * 64 + row;
        if (!allocated_[line] || !hit_ok_[line]) {
          line_actions_.push_back(line);
          allocate_line(line);
        }
        for (int half = 0; half < 2; half++) {
          int sector = line * 2 + half;
          if (state_[sector] == kInvalid) {
            state_[sector] = kPending;
            miss_actions_.push_back(sector);
          }
        }
      }
    }
    return drain(20000);
  }

  // run until `quads` more quads have been answered
  bool run(int quads, uint64_t limit) {
    uint64_t target = responses_ + expected_.size() + (push_pending_ ? 1 : 0) + quads;
    to_plan_ = quads;
    uint64_t start = bench_.cycle();
    while (responses_ < target) {
      if (!cycle_once()) return false;
      if (bench_.cycle() - start > limit) return fail("watchdog in run");
    }
    return true;
  }

  bool drain(uint64_t limit) {
    uint64_t start = bench_.cycle();
    while (push_pending_ || !line_actions_.empty() || !miss_actions_.empty() ||
           !outstanding_.empty() || fill_pending_ || !expected_.empty()) {
      if (!cycle_once()) return false;
      if (bench_.cycle() - start > limit) return fail("watchdog in drain");
    }
    return true;
  }

  // abandon traffic with a reset and check that nothing old comes out afterwards
  bool reset_in_traffic(int cycles) {
    to_plan_ = 1000;
    for (int i = 0; i < cycles; i++) {
      if (!cycle_once()) return false;
    }
    if (expected_.empty()) return fail("no traffic in flight at the reset");
    reset();
    for (int i = 0; i < 50; i++) {
      Vdut* d = dut();
      if (d->m_tex_rsp_valid || d->retire_valid || d->fill_done_valid) {
        return fail("output after reset without new work");
      }
      d->m_tex_rsp_ready = 1;
      step();
    }
    return true;
  }

 private:
  bool fail(const std::string& reason) {
    failures_.add(reason + " at cycle " + std::to_string(bench_.cycle()));
    return false;
  }

  void clear_inputs() {
    Vdut* d = dut();
    d->rob_push_valid = 0;
    d->rob_push_lane_valid = 0;
    d->rob_push_lane_error = 0;
    d->rob_push_lane_line = 0;
    d->rob_push_lane_half = 0;
    d->line_alloc_valid = 0;
    d->line_alloc_line = 0;
    d->miss_alloc_valid = 0;
    d->miss_alloc_id = 0;
    d->miss_alloc_line = 0;
    d->miss_alloc_half = 0;
    d->s_fill_valid = 0;
    for (int word = 0; word < 17; word++) d->s_fill_data[word] = 0;
    d->m_tex_rsp_ready = 0;
  }

  bool step() {
    if (!bench_.tick()) return fail("assertion in the bound checker");
    return true;
  }

  void allocate_line(int line) {
    generation_[line]++;
    allocated_[line] = true;
    hit_ok_[line] = true;
    state_[line * 2] = kInvalid;
    state_[line * 2 + 1] = kInvalid;
    will_error_[line * 2] = false;
    will_error_[line * 2 + 1] = false;
  }

  bool line_reusable(int line) const {
    return refs_[line] == 0 && state_[line * 2] != kPending && state_[line * 2 + 1] != kPending;
  }

  int pick_lane_line(int bank, const std::vector<int>& used) {
    std::vector<int> hits;
    std::vector<int> spare;
    for (int row = 0; row < 64; row++) {
      int line = bank * 64 + row;
      if (allocated_[line] && hit_ok_[line]) hits.push_back(line);
      bool in_plan = std::find(used.begin(), used.end(), line) != used.end();
      if (!in_plan && line_reusable(line)) spare.push_back(line);
    }
    if (!hits.empty() && (bench_.chance(reuse_chance) || spare.empty())) {
      return hits[bench_.below(hits.size())];
    }
    if (spare.empty()) return -1;
    return -2 - spare[bench_.below(spare.size())];
  }

  // build one quad, its line allocations and its misses
  bool plan_quad() {
    LanePlan lanes[kLanes];
    std::vector<int> new_lines;
    std::vector<int> used;
    bool empty = bench_.chance(empty_quad_chance);
    int first_bank = bench_.below(4);
    for (int lane = 0; lane < kLanes; lane++) {
      if (empty) break;
      lanes[lane].valid = lane == 0 || bench_.chance(0.9);
      lanes[lane].desc_error = bench_.chance(desc_error_chance);
      if (!lanes[lane].valid || lanes[lane].desc_error) continue;
      int bank = (first_bank + lane) & 3;
      if (conflict_mode == 1) bank = first_bank;
      int choice = pick_lane_line(bank, used);
      if (choice == -1) return false;
      if (choice <= -2) {
        choice = -2 - choice;
        new_lines.push_back(choice);
      }
      used.push_back(choice);
      lanes[lane].line = choice;
      lanes[lane].half = bench_.below(2);
      if (conflict_mode == 2 && lane > 0 && lanes[0].valid && !lanes[0].desc_error &&
          bench_.chance(0.5)) {
        lanes[lane].line = lanes[0].line;
        lanes[lane].half = bench_.chance(0.5) ? lanes[0].half : bench_.below(2);
      }
    }

    // count the misses first so the plan never runs out of ids
    std::vector<int> misses;
    for (int line : new_lines) {
      for (int lane = 0; lane < kLanes; lane++) {
        if (lanes[lane].valid && !lanes[lane].desc_error && lanes[lane].line == line) {
          int sector = line * 2 + lanes[lane].half;
          if (std::find(misses.begin(), misses.end(), sector) == misses.end()) {
            misses.push_back(sector);
          }
        }
      }
    }
    for (int lane = 0; lane < kLanes; lane++) {
      if (!lanes[lane].valid || lanes[lane].desc_error) continue;
      int line = lanes[lane].line;
      if (std::find(new_lines.begin(), new_lines.end(), line) != new_lines.end()) continue;
      int sector = line * 2 + lanes[lane].half;
      if (state_[sector] == kInvalid &&
          std::find(misses.begin(), misses.end(), sector) == misses.end()) {
        misses.push_back(sector);
      }
    }
    int free_after_queue = static_cast<int>(free_ids_.size()) - static_cast<int>(miss_actions_.size());
    if (static_cast<int>(misses.size()) > free_after_queue) return false;

    for (int line : new_lines) {
      allocate_line(line);
      line_actions_.push_back(line);
    }
    for (int sector : misses) {
      state_[sector] = kPending;
      will_error_[sector] = bench_.chance(fill_error_chance);
      miss_actions_.push_back(sector);
    }

    Quad quad;
    for (int lane = 0; lane < kLanes; lane++) {
      if (lanes[lane].valid) quad.lane_valid |= 1u << lane;
      if (lanes[lane].valid && lanes[lane].desc_error) quad.lane_error |= 1u << lane;
      if (lanes[lane].half) quad.lane_half |= 1u << lane;
      quad.line[lane] = lanes[lane].line;
      if (lanes[lane].valid && !lanes[lane].desc_error) {
        int line = lanes[lane].line;
        int sector = line * 2 + lanes[lane].half;
        quad.generation[lane] = generation_[line];
        refs_[line]++;
        bool errored = state_[sector] == kErrored || (state_[sector] == kPending && will_error_[sector]);
        if (errored) quad.expect_error |= 1u << lane;
      }
    }
    quad.expect_error |= quad.lane_error;
    next_quad_ = quad;
    push_pending_ = true;
    return true;
  }

  bool check_response() {
    Vdut* d = dut();
    if (expected_.empty()) return fail("response with no quad outstanding");
    const Quad& quad = expected_.front();
    uint8_t lane_valid = d->m_tex_rsp_lane_valid;
    uint8_t lane_error = d->m_tex_rsp_lane_error & lane_valid;
    if (lane_valid != quad.lane_valid) return fail("lane_valid out of order");
    if (d->m_tex_rsp_lane_error & ~lane_valid) return fail("lane_error set on an invalid lane");
    uint64_t now = bench_.cycle();
    if (hit_response_clocks && now - quad.push_cycle != hit_response_clocks) {
      return fail("hit answered " + std::to_string(now - quad.push_cycle) + " clocks after its push, expected " +
                  std::to_string(hit_response_clocks));
    }
    if (fill_response_clocks &&
        (last_fill_cycle_ <= quad.push_cycle || now - last_fill_cycle_ != fill_response_clocks)) {
      return fail("quad pushed at " + std::to_string(quad.push_cycle) + " answered at " + std::to_string(now) +
                  ", last fill at " + std::to_string(last_fill_cycle_) + ", expected the answer " +
                  std::to_string(fill_response_clocks) + " clocks after a fill taken while it waited");
    }
    if (lane_error != quad.expect_error) return fail("lane_error differs from the fills");
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((lane_valid >> lane) & 1) || ((lane_error >> lane) & 1)) continue;
      int half = (quad.lane_half >> lane) & 1;
      for (int word = 0; word < kSectorWords; word++) {
        uint32_t seen = d->m_tex_rsp_data[lane * kSectorWords + word];
        uint32_t want = pattern(quad.line[lane], half, quad.generation[lane], word);
        if (seen != want) {
          char text[160];
          std::snprintf(text, sizeof text, "lane %d line %d half %d word %d: seen %08x want %08x",
                        lane, quad.line[lane], half, word, seen, want);
          return fail(text);
        }
      }
    }
    expected_.pop_front();
    responses_++;
    return true;
  }

  bool cycle_once() {
    Vdut* d = dut();

    // outputs of the previous clock
    if (d->fill_done_valid) {
      int sector = d->fill_done_line * 2 + d->fill_done_half;
      if (state_[sector] != kPending) return fail("fill done for a sector not pending");
      state_[sector] = d->fill_done_error ? kErrored : kValid;
      if (d->fill_done_error) hit_ok_[d->fill_done_line] = false;
      free_ids_.push_back(d->fill_done_id);
    }
    if (d->retire_valid) {
      if (retire_expected_.empty()) return fail("retire with no quad outstanding");
      Quad quad = retire_expected_.front();
      retire_expected_.pop_front();
      uint8_t want = quad.lane_valid & ~quad.lane_error;
      if (d->retire_lane_valid != want) return fail("retire lanes differ from the quad");
      for (int lane = 0; lane < kLanes; lane++) {
        if (!((want >> lane) & 1)) continue;
        int line = (d->retire_lane_line >> (8 * lane)) & 0xff;
        if (line != quad.line[lane]) return fail("retire line differs from the quad");
        refs_[line]--;
      }
    }

    // handshakes decided on the values seen before the edge
    bool push = d->rob_push_valid && d->rob_push_ready;
    bool fill = d->s_fill_valid && d->s_fill_ready;
    bool pop = d->m_tex_rsp_valid && d->m_tex_rsp_ready;
    if (pop && !check_response()) return false;
    if (push) {
      next_quad_.push_cycle = bench_.cycle();
      expected_.push_back(next_quad_);
      retire_expected_.push_back(next_quad_);
      push_pending_ = false;
    }
    if (fill) {
      fill_pending_ = false;
      last_fill_cycle_ = bench_.cycle();
    }
    if (!step()) return false;

    // inputs for the next clock
    if (!push_pending_ && line_actions_.empty() && miss_actions_.empty() && to_plan_ > 0 &&
        plan_quad()) {
      to_plan_--;
    }
    d->line_alloc_valid = 0;
    d->miss_alloc_valid = 0;
    if (!line_actions_.empty()) {
      d->line_alloc_valid = 1;
      d->line_alloc_line = line_actions_.front();
      line_actions_.pop_front();
    } else if (!miss_actions_.empty() && !free_ids_.empty()) {
      int sector = miss_actions_.front();
      miss_actions_.pop_front();
      size_t pick = bench_.below(free_ids_.size());
      int id = free_ids_[pick];
      free_ids_.erase(free_ids_.begin() + pick);
      d->miss_alloc_valid = 1;
      d->miss_alloc_id = id;
      d->miss_alloc_line = sector / 2;
      d->miss_alloc_half = sector % 2;
      uint64_t latency = min_latency + bench_.below(max_latency - min_latency + 1);
      outstanding_.push_back({id, sector / 2, sector % 2, will_error_[sector],
                              bench_.cycle() + 1 + latency});
    }

    d->rob_push_valid = 0;
    if (push_pending_ && line_actions_.empty() && miss_actions_.empty() &&
        !d->miss_alloc_valid && !d->line_alloc_valid) {
      d->rob_push_valid = 1;
      d->rob_push_lane_valid = next_quad_.lane_valid;
      d->rob_push_lane_error = next_quad_.lane_error;
      d->rob_push_lane_half = next_quad_.lane_half;
      uint32_t lines = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        lines |= static_cast<uint32_t>(next_quad_.line[lane] & 0xff) << (8 * lane);
      }
      d->rob_push_lane_line = lines;
    }

    // fills leave in random order once their latency has passed
    if (!fill_pending_) {
      d->s_fill_valid = 0;
      std::vector<size_t> ready;
      for (size_t i = 0; i < outstanding_.size(); i++) {
        if (outstanding_[i].ready_cycle <= bench_.cycle()) ready.push_back(i);
      }
      if (!ready.empty() && bench_.chance(fill_chance)) {
        size_t index = ready[bench_.below(ready.size())];
        Miss miss = outstanding_[index];
        outstanding_.erase(outstanding_.begin() + index);
        uint32_t packet[17] = {};
        uint32_t head = static_cast<uint32_t>(miss.id) << 3 | (miss.error ? 1u << 8 : 0u);
        packet[0] = head;
        for (int word = 0; word < kSectorWords; word++) {
          uint32_t value = miss.error ? 0xdeadbeefu : pattern(miss.line, miss.half,
                                                              generation_[miss.line], word);
          put_bits(d->s_fill_data, 9 + 32 * word, 32, &value);
        }
        put_bits(d->s_fill_data, 0, 9, packet);
        d->s_fill_valid = 1;
        fill_pending_ = true;
      }
    }

    d->m_tex_rsp_ready = bench_.chance(rsp_ready_chance);
    d->eval();
    return true;
  }

  Bench bench_;
  Failures failures_;
  uint32_t generation_[kLines] = {};
  int refs_[kLines] = {};
  bool hit_ok_[kLines] = {};
  bool allocated_[kLines] = {};
  SectorState state_[kSectors] = {};
  bool will_error_[kSectors] = {};
  std::vector<int> free_ids_;
  std::vector<Miss> outstanding_;
  std::deque<Quad> expected_;
  std::deque<Quad> retire_expected_;
  std::deque<int> line_actions_;
  std::deque<int> miss_actions_;
  Quad next_quad_;
  int to_plan_ = 0;
  bool push_pending_ = false;
  bool fill_pending_ = false;
  uint64_t last_fill_cycle_ = 0;
  uint64_t responses_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;

  // all-hit quads, one line per bank, responses always taken
  {
    Smoke smoke(11);
    smoke.reset();
    bool ok = smoke.warm(16);
    smoke.hit_response_clocks = 5;
    uint64_t start = smoke.cycle();
    uint64_t first = smoke.responses();
    const int quads = 4096;
    ok = ok && smoke.run(quads, kWatchdog);
    uint64_t cycles = smoke.cycle() - start;
    double rate = static_cast<double>(smoke.responses() - first) / static_cast<double>(cycles);
    char detail[120];
    std::snprintf(detail, sizeof detail, "%.3f quads per clock over %llu clocks", rate,
                  static_cast<unsigned long long>(cycles));
    std::printf("all-hit rate: %s\n", detail);
    tally.record("all_hit_rate", ok && rate >= 0.95, ok ? detail : smoke.why());
  }

  // one quad at a time on fresh lines, answered a fixed time after its last fill
  {
    Smoke smoke(17);
    smoke.reset();
    smoke.reuse_chance = 0.0;
    smoke.fill_latency(20, 40);
    smoke.fill_response_clocks = 6;
    bool ok = true;
    for (int quad = 0; quad < 64 && ok; quad++) ok = smoke.run(1, kWatchdog) && smoke.drain(kWatchdog);
    tally.record("fill_latency", ok, ok ? "64 quads answered 6 clocks after their last fill" : smoke.why());
  }

  // lanes on one bank half, shared sectors and rows
  {
    Smoke smoke(12);
    smoke.reset();
    bool ok = smoke.warm(8);
    smoke.conflict_mode = 1;
    ok = ok && smoke.run(500, kWatchdog);
    smoke.conflict_mode = 2;
    ok = ok && smoke.run(500, kWatchdog) && smoke.drain(kWatchdog);
    tally.record("bank_conflicts", ok, smoke.why());
  }

  // misses answered out of order
  {
    Smoke smoke(13);
    smoke.reset();
    smoke.reuse_chance = 0.3;
    smoke.fill_latency(5, 120);
    smoke.fill_chance = 0.7;
    bool ok = smoke.run(2000, kWatchdog) && smoke.drain(kWatchdog);
    tally.record("out_of_order_fills", ok, smoke.why());
  }

  // fill errors, descriptor errors and empty quads
  {
    Smoke smoke(14);
    smoke.reset();
    smoke.reuse_chance = 0.5;
    smoke.fill_latency(2, 40);
    smoke.fill_error_chance = 0.15;
    smoke.desc_error_chance = 0.1;
    smoke.empty_quad_chance = 0.05;
    bool ok = smoke.run(2000, kWatchdog) && smoke.drain(kWatchdog);
    tally.record("errors", ok, smoke.why());
  }

  // everything at once under response backpressure
  {
    Smoke smoke(15);
    smoke.reset();
    smoke.rsp_ready_chance = 0.6;
    smoke.reuse_chance = 0.7;
    smoke.fill_latency(1, 60);
    smoke.fill_chance = 0.8;
    smoke.fill_error_chance = 0.05;
    smoke.desc_error_chance = 0.03;
    smoke.empty_quad_chance = 0.02;
    bool ok = smoke.run(6000, kWatchdog);
    smoke.conflict_mode = 2;
    ok = ok && smoke.run(2000, kWatchdog) && smoke.drain(kWatchdog);
    tally.record("backpressure_mix", ok, smoke.why());
  }

  // reset with quads and fills in flight, then fresh traffic
  {
    Smoke smoke(16);
    smoke.reset();
    smoke.reuse_chance = 0.5;
    smoke.fill_latency(10, 80);
    smoke.rsp_ready_chance = 0.5;
    bool ok = smoke.reset_in_traffic(400);
    ok = ok && smoke.run(500, kWatchdog) && smoke.drain(kWatchdog);
    tally.record("reset_in_traffic", ok, smoke.why());
  }

  return tally.finish();
}
