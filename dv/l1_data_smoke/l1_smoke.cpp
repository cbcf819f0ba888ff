#include <cstdint>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include "../common/harness.h"
#include "../common/report.h"

namespace {

constexpr int kLanes = 4;
constexpr int kL1Id = 3;
constexpr int kSectorWords = 16;
constexpr uint64_t kWatchdog = 200000;

// descriptor record fields
constexpr int kDescBase = 1;
constexpr int kDescPitch = 29;
constexpr int kDescTexel = 45;
constexpr int kDescCtx = 76;
constexpr int kDescVersion = 111;

// miss request fields
constexpr int kReqL1 = 0;
constexpr int kReqMissId = 3;
constexpr int kReqSlot = 8;
constexpr int kReqVersion = 18;
constexpr int kReqTile = 62;
constexpr int kReqLine = 94;
constexpr int kReqSector = 95;

struct Surface {
  int slot;
  bool enable;
  uint64_t base;
  uint32_t pitch_units;
  int texel_log2;
  int ctx;
  int version;
};

const Surface kSurface = {5, true, 0x12345000ull, 4, 2, 1, 7};
const Surface kDisabled = {9, false, 0x20000000ull, 4, 2, 0, 1};

uint32_t memory_word(uint64_t address) {
  uint32_t value = static_cast<uint32_t>(address >> 2) * 0x9e3779b9u;
  value ^= static_cast<uint32_t>(address >> 34) * 0x85ebca6bu;
  value ^= value >> 16;
  value *= 0x7feb352du;
  value ^= value >> 15;
  return value;
}

uint64_t sector_address(const Surface& surface, uint32_t x, uint32_t y) {
  uint64_t bx = static_cast<uint64_t>(x) << surface.texel_log2;
  uint64_t tx = bx >> 5;
  uint64_t ty = y >> 3;
  uint64_t offset = ty * surface.pitch_units * 512 + tx * 256;
  uint64_t tile = (surface.base + offset) & ((1ull << 40) - 1);
  uint64_t line = (y >> 2) & 1;
  uint64_t half = (bx >> 4) & 1;
  return tile + line * 128 + half * 64;
}

struct Quad {
  const Surface* surface;
  uint8_t lane_valid;
  uint32_t x[kLanes];
  uint32_t y[kLanes];
};

struct Fill {
  int id;
  uint64_t address;
  uint64_t ready_cycle;
};

class L1Smoke {
 public:
  explicit L1Smoke(uint32_t seed) : bench_(seed) {}

  Vdut* dut() { return bench_.dut(); }
  bool failed() const { return !failures_.ok(); }
  const std::string& why() const { return failures_.first(); }
  uint64_t cycle() const { return bench_.cycle(); }

  double rsp_ready_chance = 1.0;
  int min_latency = 10;
  int max_latency = 40;

  // scrubber stand-in: reads one line per clock and invalidates every valid line it reads
  bool scrub = false;
  uint64_t invalidates = 0;

  bool reset() {
    Vdut* d = dut();
    d->rst_n = 0;
    d->l1_id = kL1Id;
    d->enable = 0;
    d->s_tex_req_valid = 0;
    d->m_tex_rsp_ready = 0;
    d->bcast_valid = 0;
    d->m_refill_ready = 0;
    d->s_refill_rsp_valid = 0;
    d->m_req_ready = 0;
    d->s_fill_valid = 0;
    d->epoch = 0;
    d->sweep_valid = 0;
    d->inv_valid = 0;
    for (int i = 0; i < 4; i++) bench_.tick();
    d->rst_n = 1;
    for (int i = 0; i < 20 && !d->init_done; i++) bench_.tick();
    if (!d->init_done) return fail("init_done never rose");
    d->enable = 1;
    return step();
  }

  void queue(const Quad& quad) { to_send_.push_back(quad); }

  // run until every queued quad has been answered
  bool run() {
    uint64_t start = bench_.cycle();
    while (!to_send_.empty() || !expected_.empty()) {
      if (!cycle_once()) return false;
      if (bench_.cycle() - start > kWatchdog) return fail("watchdog");
    }
    return true;
  }

  uint64_t requests() const { return requests_; }

 private:
  bool fail(const std::string& reason) {
    failures_.add(reason + " at cycle " + std::to_string(bench_.cycle()));
    return false;
  }

  bool step() {
    if (!bench_.tick()) return fail("assertion in a bound checker");
    return true;
  }

  void drive_descriptor(const Surface& surface) {
    Vdut* d = dut();
    uint32_t desc[4] = {0, 0, 0, 0};
    uint32_t enable = surface.enable ? 1 : 0;
    uint32_t base = static_cast<uint32_t>(surface.base >> 12);
    uint32_t pitch = surface.pitch_units;
    uint32_t texel = static_cast<uint32_t>(surface.texel_log2);
    uint32_t ctx = static_cast<uint32_t>(surface.ctx);
    uint32_t version = static_cast<uint32_t>(surface.version);
    put_bits(desc, 0, 1, &enable);
    put_bits(desc, kDescBase, 28, &base);
    put_bits(desc, kDescPitch, 16, &pitch);
    put_bits(desc, kDescTexel, 2, &texel);
    put_bits(desc, kDescCtx, 3, &ctx);
    put_bits(desc, kDescVersion, 8, &version);
    for (int word = 0; word < 4; word++) d->s_refill_rsp_desc[word] = desc[word];
    d->s_refill_rsp_slot = surface.slot;
    d->s_refill_rsp_valid = 1;
  }

  bool check_response() {
    Vdut* d = dut();
    if (expected_.empty()) return fail("response with no quad outstanding");
    const Quad& quad = expected_.front();
    if (d->m_tex_rsp_lane_valid != quad.lane_valid) return fail("lane_valid out of order");
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((quad.lane_valid >> lane) & 1)) continue;
      bool error = (d->m_tex_rsp_lane_error >> lane) & 1;
      if (!quad.surface->enable) {
        if (!error) return fail("disabled slot answered without lane_error");
        continue;
      }
      if (error) return fail("lane_error on an enabled slot");
      uint64_t address = sector_address(*quad.surface, quad.x[lane], quad.y[lane]);
      for (int word = 0; word < kSectorWords; word++) {
        uint32_t seen = d->m_tex_rsp_data[lane * kSectorWords + word];
        uint32_t want = memory_word(address + 4 * word);
        if (seen != want) {
          char text[200];
          std::snprintf(text, sizeof text,
                        "lane %d (x %u, y %u) sector %010llx word %d: seen %08x want %08x", lane,
                        quad.x[lane], quad.y[lane], static_cast<unsigned long long>(address),
                        word, seen, want);
          return fail(text);
        }
      }
    }
    expected_.pop_front();
    return true;
  }

  bool cycle_once() {
    Vdut* d = dut();

    // handshakes on the values before the edge
    bool request = d->s_tex_req_valid && d->s_tex_req_ready;
    bool response = d->m_tex_rsp_valid && d->m_tex_rsp_ready;
    bool refill = d->m_refill_valid && d->m_refill_ready;
    bool miss = d->m_req_valid && d->m_req_ready;
    bool fill = d->s_fill_valid && d->s_fill_ready;
    bool answer = d->sweep_rsp_valid && d->sweep_rsp_tag_valid && sweep_answered_ >= 0;
    uint32_t answer_slot = d->sweep_rsp_slot;
    uint32_t answer_version = d->sweep_rsp_version;

    if (response && !check_response()) return false;
    if (request) {
      expected_.push_back(to_send_.front());
      to_send_.pop_front();
    }
    if (refill) refill_slots_.push_back({static_cast<int>(d->m_refill_slot), bench_.cycle() + 3});
    if (miss) {
      uint32_t field[2];
      get_bits(d->m_req_data, kReqL1, 3, field);
      if (field[0] != kL1Id) return fail("miss request carries the wrong L1 number");
      get_bits(d->m_req_data, kReqSlot, 10, field);
      if (field[0] != static_cast<uint32_t>(kSurface.slot)) return fail("miss for another slot");
      get_bits(d->m_req_data, kReqVersion, 8, field);
      if (field[0] != static_cast<uint32_t>(kSurface.version)) return fail("miss version");
      uint32_t id;
      uint32_t tile;
      uint32_t line;
      uint32_t sector;
      get_bits(d->m_req_data, kReqMissId, 5, &id);
      get_bits(d->m_req_data, kReqTile, 32, &tile);
      get_bits(d->m_req_data, kReqLine, 1, &line);
      get_bits(d->m_req_data, kReqSector, 1, &sector);
      uint64_t address = (static_cast<uint64_t>(tile) << 8) + line * 128 + sector * 64;
      uint64_t latency = min_latency + bench_.below(max_latency - min_latency + 1);
      fills_.push_back({static_cast<int>(id), address, bench_.cycle() + latency});
      requests_++;
    }
    if (fill) fill_pending_ = false;
    if (!step()) return false;

    // invalidate what was read, read the next line
    d->inv_valid = answer;
    if (answer) {
      d->inv_line = sweep_answered_;
      d->inv_slot = answer_slot;
      d->inv_version = answer_version;
      invalidates++;
    }
    sweep_answered_ = sweep_held_;
    d->sweep_valid = scrub;
    d->sweep_line = sweep_next_;
    sweep_held_ = scrub ? sweep_next_ : -1;
    sweep_next_ = (sweep_next_ + 1) & 0xff;

    // texture request, held until taken
    if (!d->s_tex_req_valid || request) {
      d->s_tex_req_valid = 0;
      if (!to_send_.empty()) {
        const Quad& quad = to_send_.front();
        d->s_tex_req_valid = 1;
        d->s_tex_req_slot = quad.surface->slot;
        d->s_tex_req_lane_valid = quad.lane_valid;
        uint64_t xs = 0;
        uint64_t ys = 0;
        for (int lane = 0; lane < kLanes; lane++) {
          xs |= static_cast<uint64_t>(quad.x[lane] & 0xffff) << (16 * lane);
          ys |= static_cast<uint64_t>(quad.y[lane] & 0xffff) << (16 * lane);
        }
        d->s_tex_req_x = xs;
        d->s_tex_req_y = ys;
      }
    }

    // descriptor refills answered a few clocks later
    d->s_refill_rsp_valid = 0;
    if (!refill_slots_.empty() && refill_slots_.front().second <= bench_.cycle()) {
      int slot = refill_slots_.front().first;
      refill_slots_.pop_front();
      drive_descriptor(slot == kDisabled.slot ? kDisabled : kSurface);
    }
    d->m_refill_ready = 1;
    d->m_req_ready = bench_.chance(0.8);

    // fills in random order after their latency
    if (!fill_pending_) {
      d->s_fill_valid = 0;
      std::vector<size_t> ready;
      for (size_t i = 0; i < fills_.size(); i++) {
        if (fills_[i].ready_cycle <= bench_.cycle()) ready.push_back(i);
      }
      if (!ready.empty()) {
        size_t index = ready[bench_.below(ready.size())];
        Fill entry = fills_[index];
        fills_.erase(fills_.begin() + index);
        uint32_t head = static_cast<uint32_t>(kL1Id) | static_cast<uint32_t>(entry.id) << 3;
        put_bits(d->s_fill_data, 0, 9, &head);
        for (int word = 0; word < kSectorWords; word++) {
          uint32_t value = memory_word(entry.address + 4 * word);
          put_bits(d->s_fill_data, 9 + 32 * word, 32, &value);
        }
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
  std::deque<Quad> to_send_;
  std::deque<Quad> expected_;
  std::deque<std::pair<int, uint64_t>> refill_slots_;
  std::vector<Fill> fills_;
  bool fill_pending_ = false;
  uint64_t requests_ = 0;
  int sweep_next_ = 0;
  int sweep_held_ = -1;
  int sweep_answered_ = -1;
};

Quad footprint(const Surface* surface, uint32_t x, uint32_t y, uint8_t lane_valid) {
  Quad quad;
  quad.surface = surface;
  quad.lane_valid = lane_valid;
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = x + (lane & 1);
    quad.y[lane] = y + (lane >> 1);
  }
  return quad;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  L1Smoke smoke(21);
  std::mt19937 random(21);
  bool ok = smoke.reset();

  // first touch of a 32 x 32 texel region, misses answered out of order
  for (uint32_t y = 0; y < 32 && ok; y += 2) {
    for (uint32_t x = 0; x < 32; x += 2) {
      smoke.queue(footprint(&kSurface, x, y, 0xf));
    }
  }
  ok = ok && smoke.run();
  tally.record("l1_first_touch", ok, smoke.why());
  std::printf("first touch: %llu miss requests\n", static_cast<unsigned long long>(smoke.requests()));

  // partial quads, a disabled slot and scattered lanes under backpressure
  smoke.rsp_ready_chance = 0.5;
  for (int i = 0; i < 200 && ok; i++) {
    Quad quad = footprint(&kSurface, random() % 31, random() % 31, 1 + random() % 15);
    if (i % 17 == 5) quad.surface = &kDisabled;
    if (i % 7 == 3) {
      for (int lane = 0; lane < kLanes; lane++) {
        quad.x[lane] = random() % 64;
        quad.y[lane] = random() % 64;
      }
    }
    smoke.queue(quad);
  }
  ok = ok && smoke.run();
  tally.record("l1_mixed_quads", ok, smoke.why());

  // all-hit bilinear footprints in the resident region
  smoke.rsp_ready_chance = 1.0;
  const int quads = 2000;
  for (int i = 0; i < quads && ok; i++) {
    smoke.queue(footprint(&kSurface, random() % 31, random() % 31, 0xf));
  }
  uint64_t before = smoke.requests();
  uint64_t start = smoke.cycle();
  ok = ok && smoke.run();
  uint64_t cycles = smoke.cycle() - start;
  double rate = static_cast<double>(quads) / static_cast<double>(cycles);
  char detail[160];
  std::snprintf(detail, sizeof detail, "%.3f quads per clock over %llu clocks, %llu misses", rate,
                static_cast<unsigned long long>(cycles),
                static_cast<unsigned long long>(smoke.requests() - before));
  std::printf("all-hit rate through ctc_l1: %s\n", detail);
  tally.record("l1_all_hit_rate", ok && rate >= 0.95, ok ? detail : smoke.why());

  // every valid line is invalidated as the scrubber passes, while quads hit, wait on fills and
  // refetch the same lines
  smoke.rsp_ready_chance = 0.7;
  smoke.scrub = true;
  for (int i = 0; i < 1500 && ok; i++) {
    smoke.queue(footprint(&kSurface, random() % 31, random() % 31, 1 + random() % 15));
  }
  before = smoke.requests();
  ok = ok && smoke.run();
  smoke.scrub = false;
  uint64_t refetched = smoke.requests() - before;
  std::snprintf(detail, sizeof detail, "%llu invalidates, %llu miss requests",
                static_cast<unsigned long long>(smoke.invalidates), static_cast<unsigned long long>(refetched));
  std::printf("scrub under traffic: %s\n", detail);
  tally.record("l1_scrub_under_traffic", ok && smoke.invalidates > 100 && refetched > 0, ok ? detail : smoke.why());

  return tally.finish();
}
