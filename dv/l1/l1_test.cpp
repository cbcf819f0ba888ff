#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "l1_env.h"

using namespace l1;

namespace {

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

struct Outcome {
  bool pass = false;
  std::string detail;
};

Outcome verdict(Env& env, bool ok, const std::string& note = "") {
  Outcome outcome;
  outcome.pass = ok && !env.failed();
  outcome.detail = env.failed() ? env.why() : note;
  return outcome;
}

Outcome failure(const std::string& detail) { return Outcome{false, detail}; }

// surfaces

class Surfaces {
 public:
  explicit Surfaces(uint32_t seed) : random_(seed) {}

  std::mt19937& random() { return random_; }
  uint32_t below(uint32_t limit) { return limit ? random_() % limit : 0; }
  bool chance(double probability) { return (random_() & 0xffff) < probability * 65536.0; }

  Descriptor make(int texel_log2, bool compressed = false, bool enable = true) {
    Descriptor desc;
    desc.enable = enable;
    desc.base = ((static_cast<uint64_t>(random_()) << 12) ^ (static_cast<uint64_t>(random_()) << 24)) &
                kAddressMask & ~0xfffull;
    desc.pitch = 16 + below(64);
    desc.texel_log2 = texel_log2;
    desc.compressed = compressed;
    // kept below 2^39 so that the metadata address never wraps
    desc.meta_base = static_cast<uint64_t>(below(1u << 27)) << 12;
    desc.ctx = static_cast<int>(below(8));
    desc.clear = random_();
    desc.version = static_cast<int>(below(256));
    return desc;
  }

  // version bump
  Descriptor bump(const Descriptor& old, bool relayout) {
    Descriptor desc = old;
    if (relayout) {
      uint32_t kind = below(10);
      bool compressed = kind < 2;
      int texel = kind == 0 ? 2 : static_cast<int>(below(4));
      desc = make(texel, compressed, kind != 9);
    }
    desc.version = (old.version + 1 + static_cast<int>(below(3))) & 0xff;
    return desc;
  }

 private:
  std::mt19937 random_;
};

Quad bilinear(int slot, uint32_t x, uint32_t y, uint8_t lane_valid = 0xf) {
  Quad quad;
  quad.slot = slot;
  quad.lane_valid = lane_valid;
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = (x + (lane & 1)) & 0xffff;
    quad.y[lane] = (y + (lane >> 1)) & 0xffff;
  }
  return quad;
}

uint32_t sector_width(int texel_log2) { return 16u >> texel_log2; }
uint32_t tile_width(int texel_log2) { return 32u >> texel_log2; }

// lanes inside one sector
Quad in_sector(Surfaces& surfaces, int slot, int texel_log2, uint32_t x, uint32_t y) {
  Quad quad;
  quad.slot = slot;
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = x + surfaces.below(sector_width(texel_log2));
    quad.y[lane] = y + surfaces.below(4);
  }
  return quad;
}

// mixed workload
Quad mixed_quad(Surfaces& surfaces, int slot, uint32_t x0, uint32_t y0, uint32_t width, uint32_t height) {
  uint32_t pick = surfaces.below(100);
  Quad quad;
  if (pick < 55) {
    quad = bilinear(slot, x0 + surfaces.below(width), y0 + surfaces.below(height));
  } else if (pick < 75) {
    quad.slot = slot;
    for (int lane = 0; lane < kLanes; lane++) {
      quad.x[lane] = (x0 + surfaces.below(width)) & 0xffff;
      quad.y[lane] = (y0 + surfaces.below(height)) & 0xffff;
    }
  } else if (pick < 85) {
    quad = bilinear(slot, x0 + surfaces.below(width), y0 + surfaces.below(height),
                    static_cast<uint8_t>(surfaces.below(16)));
  } else if (pick < 93) {
    quad = bilinear(slot, x0 + surfaces.below(width), y0 + surfaces.below(height));
    for (int lane = 1; lane < kLanes; lane++) {
      quad.x[lane] = quad.x[0];
      quad.y[lane] = quad.y[0];
    }
  } else {
    quad.slot = slot;
    for (int lane = 0; lane < kLanes; lane++) {
      quad.x[lane] = surfaces.below(0x10000);
      quad.y[lane] = surfaces.below(0x10000);
    }
  }
  return quad;
}

// every footprint of a region four tiles by two, which has four lines per bank and so stays
// resident whatever the set hash
std::vector<Quad> region_sweep(int slot, int texel_log2) {
  std::vector<Quad> quads;
  uint32_t width = 4 * tile_width(texel_log2);
  for (uint32_t y = 0; y + 1 < 16; y += 2) {
    for (uint32_t x = 0; x + 1 < width; x += 2) quads.push_back(bilinear(slot, x, y));
  }
  return quads;
}

size_t count_misses(const Env& env, size_t from) { return env.misses().size() - from; }

// a narrow pitch can fold two coordinates onto one sector
size_t distinct_sectors(const Env& env, const std::vector<Quad>& quads) {
  std::set<std::pair<int, uint64_t>> sectors;
  for (const Quad& quad : quads) {
    const Descriptor& desc = env.current(quad.slot);
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((quad.lane_valid >> lane) & 1)) continue;
      sectors.insert({quad.slot, locate(desc, quad.x[lane], quad.y[lane]).address});
    }
  }
  return sectors.size();
}

void moderate_backpressure(Env& env) {
  env.request_gap_chance = 0.1;
  env.rsp_ready_chance = 0.7;
  env.req_ready_chance = 0.6;
  env.refill_ready_chance = 0.5;
  env.fill_gap_chance = 0.2;
}

// tests

Outcome test_hits(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  const int slot = 3;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  std::vector<Quad> pass = region_sweep(slot, 2);
  for (int extra = 0; extra < 200; extra++) {
    pass.push_back(bilinear(slot, surfaces.below(31), surfaces.below(15)));
  }

  for (const Quad& quad : pass) env.queue(quad);
  if (!env.run_until_idle()) return verdict(env, false);
  size_t first = env.misses().size();

  for (const Quad& quad : pass) env.queue(quad);
  if (!env.run_until_idle()) return verdict(env, false);
  size_t second = count_misses(env, first);

  size_t sectors = distinct_sectors(env, pass);
  if (first != sectors) {
    return failure(format("first pass over %zu sectors: expected %zu misses, seen %zu", sectors, sectors,
                          first));
  }
  if (second != 0) {
    return failure(format("second pass over resident sectors: expected no miss, seen %zu", second));
  }
  return verdict(env, true, format("%zu quads per pass, %zu misses, then none", pass.size(), first));
}

Outcome test_misses(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  env.fill_latency_min = 10;
  env.fill_latency_max = 300;

  // more slots than the descriptor cache
  std::vector<int> slots;
  for (int index = 0; index < 24; index++) {
    int slot = 40 + index * 37;
    bool compressed = surfaces.chance(0.2);
    Descriptor desc = surfaces.make(compressed ? 2 : static_cast<int>(surfaces.below(4)), compressed);
    if (surfaces.chance(0.3)) desc.pitch = surfaces.below(0x10000);
    if (index == 5) desc.pitch = 0;
    env.preload(slot, desc);
    slots.push_back(slot);
  }
  if (!env.start()) return verdict(env, false);

  for (int index = 0; index < 8000; index++) {
    int slot = slots[surfaces.below(static_cast<uint32_t>(slots.size()))];
    env.queue(mixed_quad(surfaces, slot, surfaces.below(4096), surfaces.below(4096), 64, 64));
  }
  bool ok = env.run_until_idle();
  return verdict(env, ok,
                 format("%zu misses, peak %zu outstanding", env.misses().size(), env.peak_outstanding()));
}

Outcome test_lane_merge(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  const int slot4 = 7;
  const int slot8 = 8;
  env.preload(slot4, surfaces.make(2));
  env.preload(slot8, surfaces.make(3));
  if (!env.start()) return verdict(env, false);

  // one fresh sector per quad
  std::vector<Quad> quads;
  for (int index = 0; index < 150; index++) {
    quads.push_back(in_sector(surfaces, slot4, 2, (index % 32) * 4, (index / 32) * 4));
    quads.push_back(in_sector(surfaces, slot8, 3, (index % 32) * 2, (index / 32) * 4));
  }

  // two fresh sectors per quad
  for (int index = 0; index < 100; index++) {
    Quad first = in_sector(surfaces, slot4, 2, (index % 32) * 4, 64 + (index / 32) * 8);
    Quad second = in_sector(surfaces, slot4, 2, (index % 32) * 4, 68 + (index / 32) * 8);
    first.x[2] = second.x[2];
    first.y[2] = second.y[2];
    first.x[3] = second.x[3];
    first.y[3] = second.y[3];
    quads.push_back(first);
  }
  for (const Quad& quad : quads) env.queue(quad);
  size_t expected = distinct_sectors(env, quads);
  if (!env.run_until_idle()) return verdict(env, false);
  if (env.misses().size() != expected) {
    return failure(format("quads whose lanes share sectors: expected %zu misses, seen %zu", expected,
                          env.misses().size()));
  }
  return verdict(env, true, format("%zu misses for %zu distinct sectors", env.misses().size(), expected));
}

Outcome test_bank_conflicts(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  const int slot = 11;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // lanes on lines of one bank
  for (int index = 0; index < 600; index++) {
    Quad quad;
    quad.slot = slot;
    uint32_t parity = surfaces.below(2);
    uint32_t line = surfaces.below(2);
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t tx = parity + 2 * surfaces.below(4);
      uint32_t ty = surfaces.below(4);
      quad.x[lane] = tx * 8 + surfaces.below(8);
      quad.y[lane] = ty * 8 + line * 4 + surfaces.below(4);
    }
    env.queue(quad);
  }
  if (!env.run_until_idle()) return verdict(env, false);

  // all-hit two-line quads
  for (const Quad& quad : region_sweep(slot, 2)) env.queue(quad);
  if (!env.run_until_idle()) return verdict(env, false);
  env.request_gap_chance = 0;
  env.rsp_ready_chance = 1;
  env.req_ready_chance = 1;
  env.refill_ready_chance = 1;
  env.fill_gap_chance = 0;
  if (!env.run(20)) return verdict(env, false);

  const int quads = 4096;
  for (int index = 0; index < quads; index++) {
    uint32_t parity = surfaces.below(2);
    uint32_t ty = surfaces.below(2);
    uint32_t y = ty * 8 + surfaces.below(2) * 4 + surfaces.below(4);
    Quad quad;
    quad.slot = slot;
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t tx = parity + 2 * (lane & 1);
      quad.x[lane] = tx * 8 + surfaces.below(8);
      quad.y[lane] = y;
    }
    env.queue(quad);
  }
  size_t before = env.misses().size();
  env.clear_counters();
  if (!env.run_until_idle()) return verdict(env, false);
  uint64_t clocks = env.last_accept_edge() - env.first_accept_edge() + 1;
  double rate = static_cast<double>(quads) / static_cast<double>(clocks);
  std::string note =
      format("two-line quads: %.3f quads per clock, %zu misses", rate, count_misses(env, before));
  if (count_misses(env, before) != 0) return failure("resident two-line quads sent misses: " + note);
  if (rate < 0.95 * 0.5) {
    return failure("expected at least 0.475 quads per clock (one extra clock per extra line), " + note);
  }
  return verdict(env, true, note);
}

Outcome test_pending_hits(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  env.fill_latency_min = 300;
  env.fill_latency_max = 500;
  const int slot = 12;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // three quads per slow sector
  std::vector<Quad> quads;
  for (int index = 0; index < 40; index++) {
    for (int copy = 0; copy < 3; copy++) {
      Quad quad = in_sector(surfaces, slot, 2, (index % 16) * 4, (index / 16) * 4);
      quad.lane_valid = static_cast<uint8_t>(1 + surfaces.below(15));
      quads.push_back(quad);
      env.queue(quad);
    }
  }
  size_t sectors = distinct_sectors(env, quads);
  if (!env.run_until_idle()) return verdict(env, false);
  if (env.misses().size() != sectors) {
    return failure(format("three quads on each of %zu sectors before their fills: expected %zu misses, "
                          "seen %zu",
                          sectors, sectors, env.misses().size()));
  }

  // long-pending sector
  size_t before = env.misses().size();
  env.hold_miss = [](const Miss&) { return true; };
  env.queue(bilinear(slot, 200, 40));
  if (!env.run_until([&env] { return env.outstanding() == 1; }, 2000, "the miss")) return verdict(env, false);
  if (!env.run(200)) return verdict(env, false);
  env.queue(bilinear(slot, 200, 40, 0x3));
  env.queue(bilinear(slot, 200, 40, 0xc));
  if (!env.run(300)) return verdict(env, false);
  env.release_fills();
  if (!env.run_until_idle()) return verdict(env, false);
  size_t extra = count_misses(env, before);
  if (extra != 1) {
    return failure(format("two quads on a sector pending for 500 clocks: expected 1 miss, seen %zu", extra));
  }
  return verdict(env, true, format("%zu sectors, %zu misses", sectors + 1, env.misses().size()));
}

Outcome test_fill_order(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  env.fill_latency_min = 1;
  env.fill_latency_max = 600;
  const int slot = 13;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  for (int index = 0; index < 1500; index++) env.queue(mixed_quad(surfaces, slot, 0, 0, 256, 128));
  if (!env.run_until_idle()) return verdict(env, false);

  // fills in reverse order
  int sequence = 0;
  env.latency_of = [&sequence](const Miss&) { return static_cast<uint32_t>(2000 - 40 * (sequence++ % 40)); };
  env.req_ready_chance = 1;
  for (int index = 0; index < 40; index++) {
    env.queue(in_sector(surfaces, slot, 2, 512 + index * 4, 512));
  }
  bool ok = env.run_until_idle();
  return verdict(env, ok, format("%zu misses", env.misses().size()));
}

Outcome test_victim_refs(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  env.rsp_ready_chance = 0.8;
  env.fill_latency_min = 2;
  env.fill_latency_max = 20;
  const int slot = 14;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // bank 0: even tile columns, rows 0 to 3
  auto bank0_texel = [&surfaces](uint32_t tile_column, uint32_t tile_row) {
    return std::make_pair(tile_column * 8 + surfaces.below(8), tile_row * 8 + surfaces.below(4));
  };

  for (int round = 0; round < 3; round++) {
    // head quad on slow fills
    Quad first;
    first.slot = slot;
    std::set<uint64_t> slow;
    const Descriptor& desc = env.current(slot);
    for (int lane = 0; lane < kLanes; lane++) {
      auto texel = bank0_texel(2 * lane + 8 * round, 20);
      first.x[lane] = texel.first;
      first.y[lane] = texel.second;
      slow.insert(locate(desc, first.x[lane], first.y[lane]).address);
    }
    env.hold_miss = [slow](const Miss& miss) { return slow.count(miss.address) != 0; };
    env.queue(first);

    // thrash the same bank
    for (int index = 0; index < 400; index++) {
      Quad quad;
      quad.slot = slot;
      for (int lane = 0; lane < kLanes; lane++) {
        auto texel = bank0_texel(2 * surfaces.below(16), surfaces.below(16));
        quad.x[lane] = texel.first;
        quad.y[lane] = texel.second;
      }
      env.queue(quad);
    }
    if (!env.run(3000)) return verdict(env, false);
    env.release_fills();
    if (!env.run_until_idle()) return verdict(env, false);
  }
  return verdict(env, true, format("%zu misses", env.misses().size()));
}

Outcome test_miss_table_full(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  env.rsp_ready_chance = 0.8;
  const int slot = 15;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // fills held
  env.hold_fills = true;
  std::vector<Quad> quads;
  for (int index = 0; index < 24; index++) {
    Quad quad;
    quad.slot = slot;
    for (int lane = 0; lane < kLanes; lane++) {
      int sector = index * 4 + lane;
      quad.x[lane] = (sector % 32) * 4 + surfaces.below(4);
      quad.y[lane] = (sector / 32) * 4 + surfaces.below(4);
    }
    quads.push_back(quad);
    env.queue(quad);
  }
  size_t sectors = distinct_sectors(env, quads);
  if (!env.run(1500)) return verdict(env, false);
  size_t held = env.outstanding();
  if (held != kMissIds) {
    return failure(format("%zu fresh sectors with fills held: expected %d misses outstanding, seen %zu",
                          sectors, kMissIds, held));
  }
  env.release_fills();
  if (!env.run_until_idle()) return verdict(env, false);
  if (env.misses().size() != sectors) {
    return failure(format("%zu fresh sectors: expected %zu misses, seen %zu", sectors, sectors,
                          env.misses().size()));
  }
  return verdict(env, true, format("peak %zu outstanding, %zu misses", env.peak_outstanding(), sectors));
}

Outcome test_error_fills(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  env.rsp_ready_chance = 0.8;
  const int slot = 16;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  for (int round = 0; round < 10; round++) {
    const Descriptor& desc = env.current(slot);
    uint32_t x = round * 8;
    uint32_t y = 0;
    uint64_t errored = locate(desc, x, y).address;
    std::set<uint64_t> failed_once;
    env.hold_miss = [errored](const Miss& miss) { return miss.address == errored; };
    env.error_miss = [errored, failed_once](const Miss& miss) mutable {
      return miss.address == errored && failed_once.insert(miss.address).second;
    };

    // lanes 0 and 1 on the errored sector, 2 and 3 on the next one
    Quad first;
    first.slot = slot;
    for (int lane = 0; lane < kLanes; lane++) {
      first.x[lane] = x + (lane >= 2 ? 4 : 0) + (lane & 1);
      first.y[lane] = y + 1;
    }
    uint64_t first_id = env.queue(first);
    if (!env.run(200)) return verdict(env, false);
    uint64_t second_id = env.queue(bilinear(slot, x + 1, y + 2));
    if (!env.run(200)) return verdict(env, false);
    size_t before = env.misses().size();
    env.release_fills();
    if (!env.run_until_idle()) return verdict(env, false);

    uint64_t third_id = env.queue(bilinear(slot, x, y));
    if (!env.run_until_idle()) return verdict(env, false);
    const Completed* split = env.find_completed(first_id);
    const Completed* waiting = env.find_completed(second_id);
    const Completed* later = env.find_completed(third_id);
    if (split->lane_error != 0x3) {
      return failure(format("round %d: quad with lanes 0 and 1 on a sector whose fill failed: expected "
                            "lane_error 0x3, seen 0x%x",
                            round, split->lane_error));
    }
    if (waiting->lane_error != 0xf) {
      return failure(format("round %d: quad waiting on the failed fill: expected lane_error 0xf, seen 0x%x",
                            round, waiting->lane_error));
    }
    if (later->lane_error != 0 || count_misses(env, before) != 1) {
      return failure(format("round %d: lookup after the failed fill: expected one new miss and no error, "
                            "seen %zu misses and lane_error 0x%x",
                            round, count_misses(env, before), later->lane_error));
    }
  }

  // random errors
  env.hold_miss = nullptr;
  env.error_miss = nullptr;
  env.error_chance = 0.1;
  moderate_backpressure(env);
  for (int index = 0; index < 1500; index++) env.queue(mixed_quad(surfaces, slot, 0, 64, 128, 64));
  bool ok = env.run_until_idle();
  return verdict(env, ok, format("%zu misses", env.misses().size()));
}

Outcome test_error_sibling(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int slot = 17;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  for (int round = 0; round < 4; round++) {
    const Descriptor& desc = env.current(slot);
    uint32_t x = round * 8;
    uint32_t y = round % 2 ? 4 : 0;
    uint64_t pending = locate(desc, x, y).address;
    uint64_t errored = locate(desc, x + 4, y).address;
    env.hold_miss = [pending](const Miss& miss) { return miss.address == pending; };
    env.error_miss = [errored](const Miss& miss) { return miss.address == errored; };

    // lanes 0 and 1 on a sector whose fill is held, 2 and 3 on its sibling whose fill fails
    Quad first = bilinear(slot, x, y);
    first.x[2] = x + 4;
    first.x[3] = x + 5;
    size_t before = env.misses().size();
    env.queue(first);
    if (!env.run(300)) return verdict(env, false);

    // quad on the pending sector
    env.queue(bilinear(slot, x + 1, y + 1));
    if (!env.run(300)) return verdict(env, false);
    env.release_fills();
    env.error_miss = nullptr;
    if (!env.run_until_idle()) return verdict(env, false);
    if (count_misses(env, before) != 3) {
      return failure(format("round %d: sibling fill failed while a sector was pending, then a quad on the "
                            "pending sector of the abandoned line: expected 3 misses, seen %zu",
                            round, count_misses(env, before)));
    }
  }
  return verdict(env, true);
}

// the quad on the pending sector is accepted one to four clocks after the errored fill
Outcome test_error_sibling_next_clock(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int slot = 18;
  const uint32_t latency = 60;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  std::string gaps;
  for (int round = 0; round < 8; round++) {
    uint64_t gap = 1 + round % 4;
    const Descriptor& desc = env.current(slot);
    uint32_t x = round * 8;
    uint32_t y = round % 2 ? 4 : 0;
    uint64_t pending = locate(desc, x, y).address;
    uint64_t errored = locate(desc, x + 4, y).address;
    env.hold_miss = [pending](const Miss& miss) { return miss.address == pending; };
    env.error_miss = [errored](const Miss& miss) { return miss.address == errored; };
    env.latency_of = [latency](const Miss&) { return latency; };

    Quad first = bilinear(slot, x, y);
    first.x[2] = x + 4;
    first.x[3] = x + 5;
    size_t before = env.misses().size();
    env.queue(first);
    if (!env.run_until([&] { return env.misses().size() >= before + 2; }, 400, "the two misses")) {
      return verdict(env, false);
    }
    uint64_t due = 0;
    for (size_t index = before; index < env.misses().size(); index++) {
      if (env.misses()[index].address == errored) due = env.misses()[index].due_edge;
    }

    // queued after the edge before the target clock, so the next drive offers it
    if (!env.run_until([&] { return env.edge() + 1 >= due + gap; }, 400, "the errored fill")) {
      return verdict(env, false);
    }
    uint64_t late_id = env.queue(bilinear(slot, x + 1, y + 1));
    if (!env.run_until([&] { return env.was_accepted(late_id); }, 400, "the late quad")) {
      return verdict(env, false);
    }
    if (!env.run(100)) return verdict(env, false);
    env.release_fills();
    env.error_miss = nullptr;
    env.latency_of = nullptr;
    if (!env.run_until_idle()) return verdict(env, false);

    uint64_t filled = env.last_errored_fill(slot, desc.version, errored);
    const Completed* late = env.find_completed(late_id);
    if (filled == 0 || late->accept_edge <= filled) {
      return failure(format("round %d: the quad on the pending sector was accepted at clock %" PRIu64
                            ", not after the errored fill at clock %" PRIu64,
                            round, late->accept_edge, filled));
    }
    uint64_t seen_gap = late->accept_edge - filled;
    gaps += format("%s%" PRIu64, gaps.empty() ? "" : " ", seen_gap);
    if (count_misses(env, before) != 3) {
      return failure(format("round %d: quad on the pending sector accepted %" PRIu64 " clocks after the "
                            "errored fill of its sibling: expected 3 misses, seen %zu",
                            round, seen_gap, count_misses(env, before)));
    }
  }
  return verdict(env, true, "accepted after the errored fill by " + gaps + " clocks");
}

Outcome test_outdated(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int slot_a = 20;
  const int slot_b = 21;
  const int slot_c = 22;
  Descriptor old_a = surfaces.make(2);
  env.preload(slot_a, old_a);
  env.preload(slot_b, surfaces.make(2));
  env.preload(slot_c, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // warm slot A
  for (const Quad& quad : region_sweep(slot_a, 2)) env.queue(quad);
  if (!env.run_until_idle()) return verdict(env, false);

  // fill the miss table from slot B, then a quad of B that must wait at the tag stage
  env.hold_fills = true;
  for (int index = 0; index < 9; index++) {
    Quad quad;
    quad.slot = slot_b;
    for (int lane = 0; lane < kLanes; lane++) {
      int sector = index * 4 + lane;
      quad.x[lane] = (sector % 16) * 4;
      quad.y[lane] = (sector / 16) * 4;
    }
    env.queue(quad);
  }
  std::vector<uint64_t> behind;
  for (int index = 0; index < 24; index++) {
    behind.push_back(env.queue(bilinear(slot_a, surfaces.below(31), surfaces.below(15))));
  }
  if (!env.run(600)) return verdict(env, false);
  size_t taken = 0;
  for (uint64_t id : behind) taken += env.was_accepted(id);
  if (taken == 0) {
    return failure("no quad of slot A was accepted behind the stalled quad, so none can be outdated");
  }

  size_t before = env.misses().size();
  Descriptor new_a = old_a;
  new_a.version = (old_a.version + 1) & 0xff;
  env.commit(slot_a, new_a);
  if (!env.run(10)) return verdict(env, false);
  env.release_fills();
  if (!env.run_until_idle()) return verdict(env, false);

  // quads that kept the old descriptor must fetch every sector privately
  size_t expected = 0;
  size_t kept_old = 0;
  for (size_t index = 0; index < taken; index++) {
    const Completed* done = env.find_completed(behind[index]);
    if (done->descriptor != 0) continue;
    kept_old++;
    expected += env.distinct_sectors(done->quad, old_a);
  }
  size_t seen = 0;
  for (size_t index = before; index < env.misses().size(); index++) {
    const Miss& miss = env.misses()[index];
    if (miss.slot == slot_a && miss.version == old_a.version && miss.outdated) seen++;
  }
  std::string note =
      format("%zu quads of slot A held before lookup, %zu kept the old descriptor", taken, kept_old);
  if (seen != expected) {
    return failure(format("commit of slot A while its quads wait before lookup: expected %zu outdated misses "
                          "of version %d (every sector of the quads that kept it), seen %zu; ",
                          expected, old_a.version, seen) +
                   note);
  }

  // a quad whose descriptor arrives only after a commit of its slot takes it directly
  env.hold_refills = true;
  env.queue(bilinear(slot_c, 5, 5));
  if (!env.run(100)) return verdict(env, false);
  Descriptor new_c = env.current(slot_c);
  new_c.version = (new_c.version + 1) & 0xff;
  env.commit(slot_c, new_c);
  if (!env.run(5)) return verdict(env, false);
  env.hold_refills = false;
  bool ok = env.run_until_idle();
  return verdict(env, ok, note);
}

Outcome test_refill_race(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  env.refill_delay_min = 0;
  env.refill_delay_max = 0;
  for (int offset = -1; offset < 5; offset++) env.preload(900 + offset, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // a refill answer with the old descriptor leaves 0 to 4 clocks before the broadcast of a new one
  for (int offset = -1; offset < 5; offset++) {
    int slot = 900 + offset;
    env.hold_refills = true;
    env.queue(bilinear(slot, 2, 2));
    if (!env.run(50)) return verdict(env, false);
    if (offset < 0) env.commit(slot, surfaces.bump(env.current(slot), true));
    env.hold_refills = false;
    if (!env.run(1 + std::max(offset, 0))) return verdict(env, false);
    if (offset >= 0) env.commit(slot, surfaces.bump(env.current(slot), true));
    if (!env.run(6)) return verdict(env, false);

    // must use the new descriptor
    uint64_t later = env.queue(bilinear(slot, 2, 2));
    if (!env.run_until_idle()) return verdict(env, false);
    const Completed* done = env.find_completed(later);
    if (done->descriptor + 1 != env.history(slot).size()) {
      return failure(format("refill answer %d clocks before a commit of slot %d: a quad accepted after the "
                            "commit used version %d",
                            offset, slot, env.history(slot)[done->descriptor].desc.version));
    }
  }
  return verdict(env, true);
}

// Two quads of an uncached slot wait in the input stage for a refill while the slot is committed
// three times, and a commit of a cached slot is placed from three clocks before to three clocks
// after the acceptance of a quad. The environment checks the one descriptor of every quad.
Outcome test_commit_point(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int cold = 40;
  const int warm = 41;
  env.preload(cold, surfaces.make(2));
  env.preload(warm, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // waiting quads keep the descriptor of their acceptance
  env.hold_refills = true;
  uint64_t first = env.queue(bilinear(cold, 3, 3));
  uint64_t second = env.queue(bilinear(cold, 40, 12));
  if (!env.run_until([&] { return env.was_accepted(second); }, 400, "the waiting quads")) {
    return verdict(env, false);
  }
  if (!env.run(20)) return verdict(env, false);
  for (int round = 0; round < 3; round++) {
    env.commit(cold, surfaces.bump(env.current(cold), true));
    if (!env.run(3 + round)) return verdict(env, false);
  }
  env.hold_refills = false;
  uint64_t later = env.queue(bilinear(cold, 3, 3));
  if (!env.run_until_idle()) return verdict(env, false);
  for (uint64_t id : {first, second}) {
    if (env.find_completed(id)->descriptor != 0) {
      return failure(format("quad #%" PRIu64 " waited for a refill through three commits and used "
                            "descriptor %zu, expected 0",
                            id, env.find_completed(id)->descriptor));
    }
  }
  if (env.find_completed(later)->descriptor != 3) {
    return failure(format("quad after three commits used descriptor %zu, expected 3",
                          env.find_completed(later)->descriptor));
  }
  const Descriptor& kept = env.history(cold)[0].desc;
  size_t waiting_misses = 0;
  for (const Miss& miss : env.misses()) {
    if (miss.slot != cold || miss.version != kept.version) continue;
    waiting_misses++;
    if (!miss.outdated) {
      return failure(format("miss of sector 0x%010" PRIx64 " for a quad that kept the old descriptor "
                            "is not outdated",
                            miss.address));
    }
  }
  if (waiting_misses == 0) return failure("the waiting quads sent no miss under the old descriptor");

  // a commit around the acceptance of a quad of a cached slot
  for (const Quad& quad : region_sweep(warm, 2)) env.queue(quad);
  if (!env.run_until_idle()) return verdict(env, false);
  int took_old = 0;
  int took_new = 0;
  for (int offset = -3; offset <= 3; offset++) {
    size_t before = env.history(warm).size() - 1;
    Descriptor next = surfaces.bump(env.current(warm), false);
    uint64_t id = 0;
    if (offset < 0) {
      env.commit(warm, next);
      if (!env.run(static_cast<uint64_t>(-offset))) return verdict(env, false);
      id = env.queue(bilinear(warm, 5, 5));
    } else {
      id = env.queue(bilinear(warm, 5, 5));
      if (!env.run(static_cast<uint64_t>(offset))) return verdict(env, false);
      env.commit(warm, next);
    }
    if (!env.run_until_idle()) return verdict(env, false);
    if (env.find_completed(id)->descriptor == before) {
      took_old++;
    } else {
      took_new++;
    }
  }
  std::string note = format("commit around acceptance: %d quads took the old descriptor, %d the new",
                            took_old, took_new);
  if (took_old == 0 || took_new == 0) return failure(note + ", expected both");
  return verdict(env, true, note);
}

Outcome test_descriptor_errors(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  const int disabled = 30;
  const int bad_2 = 31;
  const int bad_8 = 32;
  const int normal = 33;
  const int compressed = 34;
  env.preload(disabled, surfaces.make(2, false, false));
  env.preload(bad_2, surfaces.make(1, true));
  env.preload(bad_8, surfaces.make(3, true));
  env.preload(normal, surfaces.make(2));
  env.preload(compressed, surfaces.make(2, true));
  if (!env.start()) return verdict(env, false);

  const int slots[] = {disabled, bad_2, bad_8, normal, compressed, 35};
  for (int index = 0; index < 800; index++) {
    env.queue(mixed_quad(surfaces, slots[surfaces.below(6)], 0, 0, 128, 64));
  }
  if (!env.run_until_idle() || !env.run(40)) return verdict(env, false);

  uint64_t disabled_quads = 0;
  uint64_t bad_quads = 0;
  for (const Completed& done : env.completed()) {
    const Descriptor& desc = env.history(done.quad.slot)[done.descriptor].desc;
    if (done.quad.lane_valid == 0) continue;
    if (desc.disabled()) disabled_quads++;
    if (desc.bad_format()) bad_quads++;
  }
  std::string note = format("err_slot_disabled %" PRIu64 "/%" PRIu64 ", err_bad_format %" PRIu64 "/%" PRIu64,
                            disabled_quads, env.disabled_pulses(), bad_quads, env.bad_format_pulses());
  if (disabled_quads != env.disabled_pulses() || bad_quads != env.bad_format_pulses()) {
    return failure("one error pulse per quad with a faulty descriptor and a valid lane, expected/seen " +
                   note);
  }
  return verdict(env, true, note);
}

Outcome test_backpressure(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  env.request_gap_chance = 0.3;
  env.rsp_ready_chance = 0.15;
  env.req_ready_chance = 0.2;
  env.refill_ready_chance = 0.2;
  env.fill_gap_chance = 0.5;
  env.refill_delay_min = 0;
  env.refill_delay_max = 40;
  env.fill_latency_min = 1;
  env.fill_latency_max = 200;
  env.probe_handshakes = true;
  std::vector<int> slots;
  for (int index = 0; index < 20; index++) {
    int slot = 100 + index;
    env.preload(slot, surfaces.make(static_cast<int>(surfaces.below(4))));
    slots.push_back(slot);
  }
  if (!env.start()) return verdict(env, false);
  for (int index = 0; index < 4000; index++) {
    env.queue(mixed_quad(surfaces, slots[surfaces.below(20)], 0, 0, 96, 48));
  }

  // long stalls, one port at a time
  for (int phase = 0; phase < 12 && !env.idle(); phase++) {
    double saved_rsp = env.rsp_ready_chance;
    double saved_req = env.req_ready_chance;
    double saved_refill = env.refill_ready_chance;
    if (phase % 3 == 0) env.rsp_ready_chance = 0;
    if (phase % 3 == 1) env.req_ready_chance = 0;
    if (phase % 3 == 2) env.refill_ready_chance = 0;
    if (!env.run(1500)) return verdict(env, false);
    env.rsp_ready_chance = saved_rsp;
    env.req_ready_chance = saved_req;
    env.refill_ready_chance = saved_refill;
    if (!env.run(1500)) return verdict(env, false);
  }
  bool ok = env.run_until_idle();
  return verdict(env, ok, format("%zu misses", env.misses().size()));
}

Outcome test_reset(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  env.fill_latency_max = 200;
  std::vector<int> slots = {200, 201, 202, 203};
  for (int slot : slots) env.preload(slot, surfaces.make(static_cast<int>(surfaces.below(4))));
  if (!env.start()) return verdict(env, false);

  for (int round = 0; round < 5; round++) {
    for (int index = 0; index < 600; index++) {
      env.queue(mixed_quad(surfaces, slots[surfaces.below(4)], 0, 0, 128, 64));
    }
    if (round == 2) env.commit(slots[0], surfaces.bump(env.current(slots[0]), true));
    if (!env.run(300 + surfaces.below(1500))) return verdict(env, false);
    if (env.in_flight() == 0 && env.outstanding() == 0) {
      return failure(format("round %d: nothing in flight at the reset, so it tests nothing", round));
    }
    // quads left in the queue are offered in the first clock after the walk
    int walk = round == 3 ? static_cast<int>(surfaces.below(40)) : -1;
    if (!env.reset_mid_traffic(2 + static_cast<int>(surfaces.below(5)), walk)) return verdict(env, false);
  }
  bool ok = env.run_until_idle();
  return verdict(env, ok, format("%" PRIu64 " responses", env.responses()));
}

Outcome test_first_request(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int slot = 300;
  env.preload(slot, surfaces.make(2));

  // queued before reset ends, so valid is high in the first enabled clock
  uint64_t first = env.queue(bilinear(slot, 3, 3));
  env.queue(bilinear(slot, 3, 3));
  if (!env.start()) return verdict(env, false);
  if (!env.run_until_idle()) return verdict(env, false);

  Quad empty = bilinear(slot, 9, 9, 0);
  for (int round = 0; round < 3; round++) {
    env.queue(round == 1 ? empty : bilinear(slot, round * 16, 0));
    env.queue(bilinear(slot, round * 16 + 1, 1));
    if (!env.reset_mid_traffic(2)) return verdict(env, false);
    if (!env.run_until_idle()) return verdict(env, false);
  }
  if (!env.find_completed(first)) return failure("the quad offered in the first clock was not answered");
  return verdict(env, true);
}

Outcome test_texel_sizes(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  if (!env.start()) return verdict(env, false);

  std::string note;
  for (int texel_log2 = 0; texel_log2 < 4; texel_log2++) {
    int slot = 400 + texel_log2;
    env.commit(slot, surfaces.make(texel_log2));
    if (!env.run(4)) return verdict(env, false);

    // two passes over a resident region
    std::vector<Quad> pass = region_sweep(slot, texel_log2);
    for (const Quad& quad : pass) env.queue(quad);
    if (!env.run_until_idle()) return verdict(env, false);
    size_t before = env.misses().size();
    for (const Quad& quad : pass) env.queue(quad);
    if (!env.run_until_idle()) return verdict(env, false);
    if (count_misses(env, before) != 0) {
      return failure(format("texel size %d: second pass over a resident region sent %zu misses",
                            1 << texel_log2, count_misses(env, before)));
    }

    // far end of the coordinate range
    for (int index = 0; index < 500; index++) {
      env.queue(mixed_quad(surfaces, slot, index % 2 ? 0xff00 : 0, index % 3 ? 0xff80 : 0, 255, 127));
    }
    if (!env.run_until_idle()) return verdict(env, false);
    note += format("%s%d-byte texels", note.empty() ? "" : ", ", 1 << texel_log2);
  }
  return verdict(env, true, note);
}

Outcome test_throughput(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int slot = 500;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  for (const Quad& quad : region_sweep(slot, 2)) env.queue(quad);
  if (!env.run_until_idle() || !env.run(20)) return verdict(env, false);

  const int quads = 65536;
  for (int index = 0; index < quads; index++) {
    env.queue(bilinear(slot, surfaces.below(31), surfaces.below(15)));
  }
  size_t before = env.misses().size();
  env.clear_counters();
  if (!env.run_until_idle()) return verdict(env, false);
  uint64_t clocks = env.last_accept_edge() - env.first_accept_edge() + 1;
  double rate = static_cast<double>(quads) / static_cast<double>(clocks);
  std::string note =
      format("%.4f quads per clock (%.2f lookups) over %" PRIu64 " clocks", rate, 4 * rate, clocks);
  std::printf("throughput: %s\n", note.c_str());
  if (count_misses(env, before) != 0) return failure("all-hit trace sent misses; " + note);
  if (rate < 0.95) return failure("expected at least 0.95 quads per clock, " + note);
  return verdict(env, true, note);
}

Outcome test_throughput_two_slots(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int slots[2] = {510, 511};
  for (int slot : slots) env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  // two tiles by two per slot, so both slots together hold four lines per bank
  for (int slot : slots) {
    for (uint32_t y = 0; y < 16; y += 2) {
      for (uint32_t x = 0; x < 16; x += 2) env.queue(bilinear(slot, x, y));
    }
  }
  if (!env.run_until_idle() || !env.run(20)) return verdict(env, false);

  const int quads = 16384;
  for (int index = 0; index < quads; index++) {
    env.queue(bilinear(slots[index & 1], surfaces.below(15), surfaces.below(15)));
  }
  size_t before = env.misses().size();
  env.clear_counters();
  if (!env.run_until_idle()) return verdict(env, false);
  uint64_t clocks = env.last_accept_edge() - env.first_accept_edge() + 1;
  double rate = static_cast<double>(quads) / static_cast<double>(clocks);
  std::string note = format("%.4f quads per clock over %" PRIu64 " clocks", rate, clocks);
  if (count_misses(env, before) != 0) return failure("all-hit trace on two slots sent misses; " + note);
  if (rate < 0.95) return failure("two slots alternating: expected at least 0.95 quads per clock, " + note);
  return verdict(env, true, note);
}

// a hit is pushed at a + 9 and answered 5 clocks later, and a fill taken at t answers the
// quad waiting on it at t + 6
constexpr uint64_t kHitLatency = 14;
constexpr uint64_t kFillLatency = 6;

Outcome test_latency(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  const int slot = 520;
  env.preload(slot, surfaces.make(2));
  env.fill_latency_min = 30;
  env.fill_latency_max = 60;
  if (!env.start()) return verdict(env, false);

  for (const Quad& quad : region_sweep(slot, 2)) env.queue(quad);
  if (!env.run_until_idle() || !env.run(20)) return verdict(env, false);

  // hits one at a time, then back to back
  size_t first = env.completed().size();
  size_t misses = env.misses().size();
  for (int index = 0; index < 64; index++) {
    env.queue(bilinear(slot, surfaces.below(31), surfaces.below(15)));
    if (!env.run_until_idle()) return verdict(env, false);
  }
  for (int index = 0; index < 2000; index++) env.queue(bilinear(slot, surfaces.below(31), surfaces.below(15)));
  if (!env.run_until_idle()) return verdict(env, false);
  if (count_misses(env, misses) != 0) return failure("the warm region sent misses");
  size_t hits = env.completed().size() - first;
  for (size_t index = first; index < env.completed().size(); index++) {
    const Completed& done = env.completed()[index];
    uint64_t latency = done.response_edge - done.accept_edge;
    if (latency != kHitLatency) {
      return failure(format("hit %zu of %zu answered %" PRIu64 " clocks after acceptance, expected %" PRIu64,
                            index - first, hits, latency, kHitLatency));
    }
  }

  // single-lane misses one at a time, each on a sector not yet fetched
  for (uint32_t index = 0; index < 32; index++) {
    Quad quad;
    quad.slot = slot;
    quad.lane_valid = 1;
    quad.x[0] = 32 + 4 * index;
    quad.y[0] = surfaces.below(16);
    misses = env.misses().size();
    env.queue(quad);
    if (!env.run_until_idle()) return verdict(env, false);
    if (count_misses(env, misses) != 1) return failure(format("miss %u sent %zu requests", index, count_misses(env, misses)));
    const Miss& miss = env.misses().back();
    const Completed& done = env.completed().back();
    uint64_t latency = done.response_edge - miss.fill_edge;
    if (miss.fill_edge <= done.accept_edge + kHitLatency || latency != kFillLatency) {
      return failure(format("miss %u: accepted %" PRIu64 ", fill taken %" PRIu64 ", answered %" PRIu64
                            ", expected the answer %" PRIu64 " clocks after the fill",
                            index, done.accept_edge, miss.fill_edge, done.response_edge, kFillLatency));
    }
  }
  return verdict(env, true,
                 format("%zu hits answered %" PRIu64 " clocks after acceptance, 32 misses %" PRIu64
                        " clocks after their fill",
                        hits, kHitLatency, kFillLatency));
}

Outcome test_statistics(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  env.error_chance = 0.05;
  std::vector<int> slots;
  for (int index = 0; index < 8; index++) {
    int slot = 600 + index;
    Descriptor desc = surfaces.make(static_cast<int>(surfaces.below(4)), false, index != 5);
    desc.ctx = index % 4;
    env.preload(slot, desc);
    slots.push_back(slot);
  }
  if (!env.start()) return verdict(env, false);
  for (int index = 0; index < 2000; index++) {
    env.queue(mixed_quad(surfaces, slots[surfaces.below(8)], 0, 0, 96, 48));
  }
  if (!env.run_until_idle() || !env.run(40)) return verdict(env, false);

  std::map<int, StatCount> expected = env.expected_stats();
  std::map<int, StatCount> seen = env.stat_reports();
  for (int ctx = 0; ctx < 8; ctx++) {
    StatCount want = expected.count(ctx) ? expected[ctx] : StatCount{};
    StatCount got = seen.count(ctx) ? seen[ctx] : StatCount{};
    if (want.hits != got.hits || want.misses != got.misses) {
      return failure(format("context %d: expected %" PRIu64 " hits and %" PRIu64 " misses, seen %" PRIu64
                            " and %" PRIu64,
                            ctx, want.hits, want.misses, got.hits, got.misses));
    }
  }
  return verdict(env, true, format("%zu misses", env.misses().size()));
}

Outcome test_epochs(uint32_t seed) {
  Env env(seed);
  Surfaces surfaces(seed);
  moderate_backpressure(env);
  env.check_epochs = true;
  env.fill_latency_min = 20;
  env.fill_latency_max = 400;
  const int slot = 700;
  env.preload(slot, surfaces.make(2));
  if (!env.start()) return verdict(env, false);

  int epoch = 0;
  for (int round = 0; round < 30; round++) {
    for (int index = 0; index < 60; index++) env.queue(mixed_quad(surfaces, slot, 0, 0, 256, 128));
    if (!env.run(200 + surfaces.below(400))) return verdict(env, false);
    epoch ^= 1;
    env.set_epoch(epoch);
  }
  if (!env.run_until_idle() || !env.run(64)) return verdict(env, false);
  return verdict(env, true, format("%zu misses", env.misses().size()));
}

Outcome test_random(uint32_t seed, int slot_count) {
  Env env(seed);
  Surfaces surfaces(seed);
  env.request_gap_chance = 0.05 * surfaces.below(6);
  env.rsp_ready_chance = 0.3 + 0.1 * surfaces.below(8);
  env.req_ready_chance = 0.3 + 0.1 * surfaces.below(8);
  env.refill_ready_chance = 0.5;
  env.fill_gap_chance = 0.2;
  env.fill_latency_min = 2;
  env.fill_latency_max = 100 + surfaces.below(400);
  env.error_chance = 0.02;
  env.probe_handshakes = true;
  std::vector<int> slots;
  for (int index = 0; index < slot_count; index++) {
    int slot = 800 + index * 5;
    env.preload(slot, surfaces.bump(Descriptor{}, true));
    slots.push_back(slot);
  }
  if (!env.start()) return verdict(env, false);

  uint32_t count = static_cast<uint32_t>(slot_count);
  for (int round = 0; round < 120; round++) {
    for (int index = 0; index < 100; index++) {
      int slot = slots[surfaces.below(count)];
      env.queue(mixed_quad(surfaces, slot, 0, 0, 64 + 64 * (slot % 3), 64));
    }
    uint32_t commits = surfaces.below(3);
    for (uint32_t commit = 0; commit < commits; commit++) {
      int slot = slots[surfaces.below(count)];
      env.commit(slot, surfaces.bump(env.current(slot), surfaces.chance(0.5)));
      if (!env.run(surfaces.below(20))) return verdict(env, false);
    }
    if (!env.run(100 + surfaces.below(200))) return verdict(env, false);
  }
  bool ok = env.run_until_idle();
  size_t outdated = 0;
  for (const Miss& miss : env.misses()) outdated += miss.outdated;
  return verdict(env, ok, format("%zu misses, %zu outdated", env.misses().size(), outdated));
}

Outcome test_random_a(uint32_t seed) { return test_random(seed, 6); }
Outcome test_random_b(uint32_t seed) { return test_random(seed, 12); }
Outcome test_random_c(uint32_t seed) { return test_random(seed, 40); }

struct Test {
  const char* name;
  Outcome (*run)(uint32_t seed);
};

const Test kTests[] = {
    {"l1-hits", test_hits},
    {"l1-misses", test_misses},
    {"l1-lane-merge", test_lane_merge},
    {"l1-bank-conflicts", test_bank_conflicts},
    {"l1-pending-hits", test_pending_hits},
    {"l1-fill-order", test_fill_order},
    {"l1-victim-refs", test_victim_refs},
    {"l1-miss-table-full", test_miss_table_full},
    {"l1-error-fills", test_error_fills},
    {"l1-error-sibling", test_error_sibling},
    {"l1-error-sibling-next-clock", test_error_sibling_next_clock},
    {"l1-outdated", test_outdated},
    {"l1-refill-race", test_refill_race},
    {"l1-commit-point", test_commit_point},
    {"l1-descriptor-errors", test_descriptor_errors},
    {"l1-backpressure", test_backpressure},
    {"l1-reset", test_reset},
    {"l1-first-request", test_first_request},
    {"l1-texel-sizes", test_texel_sizes},
    {"l1-throughput", test_throughput},
    {"l1-throughput-two-slots", test_throughput_two_slots},
    {"l1-latency", test_latency},
    {"l1-statistics", test_statistics},
    {"l1-epochs", test_epochs},
    {"l1-random-a", test_random_a},
    {"l1-random-b", test_random_b},
    {"l1-random-c", test_random_c},
};

std::map<std::string, std::string> read_known_failures(const std::string& path) {
  std::map<std::string, std::string> known;
  if (path.empty()) return known;
  std::ifstream file(path);
  std::string line;
  while (std::getline(file, line)) {
    std::istringstream words(line);
    std::string name;
    if (!(words >> name) || name[0] == '#') continue;
    std::string reason;
    std::getline(words, reason);
    size_t start = reason.find_first_not_of(" \t");
    known[name] = start == std::string::npos ? "" : reason.substr(start);
  }
  return known;
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t base_seed = 1;
  std::string known_path;
  std::set<std::string> selected;
  for (int index = 1; index < argc; index++) {
    std::string argument = argv[index];
    if (argument == "--seed" && index + 1 < argc) {
      base_seed = static_cast<uint32_t>(std::strtoul(argv[++index], nullptr, 0));
    } else if (argument == "--known-failures" && index + 1 < argc) {
      known_path = argv[++index];
    } else if (argument == "--trace") {
      Env::trace_all = true;
    } else if (argument.rfind("+", 0) == 0) {
      continue;
    } else {
      selected.insert(argument);
    }
  }
  std::map<std::string, std::string> known = read_known_failures(known_path);

  int passed = 0;
  int failed = 0;
  int known_failed = 0;
  std::set<std::string> ran;
  for (const Test& test : kTests) {
    if (!selected.empty() && !selected.count(test.name)) continue;
    ran.insert(test.name);
    // the seed depends on the name only, so adding a test leaves the others alone
    uint32_t seed = base_seed;
    for (const char* letter = test.name; *letter; letter++) {
      seed = (seed ^ static_cast<uint8_t>(*letter)) * 16777619u;
    }
    Outcome outcome = test.run(seed);
    auto listed = known.find(test.name);
    if (listed == known.end()) {
      if (outcome.pass) {
        passed++;
        std::printf("PASS %s (seed %u): %s\n", test.name, seed, outcome.detail.c_str());
      } else {
        failed++;
        std::printf("FAIL %s (seed %u): %s\n", test.name, seed, outcome.detail.c_str());
      }
    } else if (outcome.pass) {
      failed++;
      std::printf("UNEXPECTED PASS %s (seed %u): listed as a known failure (%s)\n", test.name, seed,
                  listed->second.c_str());
    } else {
      known_failed++;
      std::printf("KNOWN FAILURE %s (seed %u): %s\n", test.name, seed, outcome.detail.c_str());
    }
    std::fflush(stdout);
  }
  for (const std::string& name : selected) {
    if (ran.count(name)) continue;
    failed++;
    std::printf("FAIL %s: no such test\n", name.c_str());
  }
  std::printf("%d known failures\n", known_failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed + known_failed > 0 ? 0 : 1;
}
