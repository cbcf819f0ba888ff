#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <initializer_list>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "report.h"
#include "slice_env.h"
#include "test_list.h"
#include "tile_codec.h"
#include "tile_format.h"

using namespace l2;

namespace {

constexpr uint64_t kSurfaceRegion = 0x1000000000ull;
constexpr uint64_t kSurfaceStride = 0x1000000ull;
constexpr uint64_t kMetaRegion = 0x2000000000ull;
constexpr uint64_t kMetaStride = 0x100000ull;
constexpr uint32_t kRegionTiles = 65536;
constexpr uint32_t kClearValue = 0xA1B2C3D4u;

class Slice {
 public:
  Slice(uint32_t seed, const std::string& name) : env(seed, name) {}

  SliceEnv env;
  std::set<uint32_t> used;

  bool ok() const { return env.ok(); }
  std::string summary() const { return env.summary(); }

  static uint64_t base(uint32_t slot) { return kSurfaceRegion + slot * kSurfaceStride; }

  void surface(uint32_t slot, uint32_t ctx, bool comp = false) {
    Descriptor descriptor;
    descriptor.base = base(slot);
    descriptor.ctx = ctx;
    descriptor.comp = comp;
    descriptor.meta_base = kMetaRegion + slot * kMetaStride;
    descriptor.clear = kClearValue;
    env.define_slot(slot, descriptor);
  }

  // a tile of the slot not used before, in slice 0, with its line 0 in the given set
  uint32_t tile(uint32_t slot, int set = -1) {
    for (;;) {
      uint32_t candidate = uint32_t(base(slot) >> 8) + env.below(kRegionTiles);
      if (used.count(candidate) || slice_of(candidate) != 0) continue;
      if (set >= 0 && set_of(candidate, 0) != uint32_t(set)) continue;
      used.insert(candidate);
      return candidate;
    }
  }

  uint64_t ask(uint32_t slot, uint32_t tile, uint32_t line, uint32_t sector, uint32_t l1) {
    return env.send(env.make_request(slot, tile, line, sector, l1));
  }

  uint64_t ask_drained(uint32_t slot, uint32_t tile, uint32_t line, uint32_t sector, uint32_t l1) {
    uint64_t serial = ask(slot, tile, line, sector, l1);
    env.drain();
    return serial;
  }

  // one request per tile, answered before the next is sent
  void ask_each(uint32_t slot, const std::vector<uint32_t>& tiles, uint32_t sector, uint32_t l1) {
    for (auto tile : tiles) {
      ask(slot, tile, 0, sector, l1);
      env.drain();
    }
  }

  std::vector<uint32_t> fresh_tiles(uint32_t slot, int count, int set = -1) {
    std::vector<uint32_t> tiles;
    for (int index = 0; index < count; index++) tiles.push_back(tile(slot, set));
    return tiles;
  }

  uint32_t reads_of(const std::vector<uint32_t>& tiles) const {
    uint32_t count = 0;
    for (auto tile : tiles) count += env.reads_of(tile);
    return count;
  }

  // line 0 of a slice 0 tile always lands in a set of even parity
  uint32_t fresh_set() {
    uint32_t set;
    do {
      set = env.below(kSets);
    } while (sets_.count(set) || __builtin_parity(set));
    sets_.insert(set);
    return set;
  }

  bool expect(bool condition, const std::string& message) {
    if (!condition) env.fail(message);
    return condition;
  }

  // the message format takes the number of reads seen
  bool expect_reads(uint32_t tile, uint32_t count, const char* format) {
    char message[400];
    std::snprintf(message, sizeof message, format, env.reads_of(tile));
    return expect(env.reads_of(tile) == count, message);
  }

  // configuration and versions

  void commit(uint32_t slot, uint32_t version) {
    env.commit(slot, version);
    env.run(4);
  }

  void first_versions(const std::vector<uint32_t>& slots) {
    for (auto slot : slots) env.commit(slot, 1);
    env.run(4);
  }

  bool start(const std::vector<uint32_t>& slots) {
    if (!env.power_up()) return false;
    first_versions(slots);
    return true;
  }

  // every context on the common mask but the listed ones
  void way_masks(uint32_t mode, uint32_t common, std::initializer_list<std::pair<int, uint32_t>> masks) {
    env.config.part_mode = mode;
    for (int ctx = 0; ctx < kContexts; ctx++) env.config.way_mask[ctx] = common;
    for (const auto& mask : masks) env.config.way_mask[mask.first] = mask.second;
    env.apply_config();
  }

  void partition(uint32_t ctx, uint32_t mask) {
    env.config.part_mode = 1;
    env.config.way_mask[ctx] = mask;
    env.apply_config();
  }

  void memory_latency(int low, int high) {
    env.memory.config.latency_min = low;
    env.memory.config.latency_max = high;
  }

  void fixed_memory(int latency) { memory_latency(latency, latency); }

  // fixed latency and no input backpressure, so that a request can be aimed at one clock of a fill
  void aimed(int latency) {
    fixed_memory(latency);
    env.memory.config.ar_ready_rate = 1.0;
    env.memory.config.beat_rate = 1.0;
    env.traffic.valid_rate = 1.0;
  }

  // observations

  uint64_t worst_latency(const std::vector<uint64_t>& serials) const {
    uint64_t worst = 0;
    for (auto serial : serials) {
      const Record& record = env.record(serial);
      if (record.answered != kNever) worst = std::max(worst, record.answered - record.accepted);
    }
    return worst;
  }

  const ReadInfo* first_read(uint32_t tile) const {
    for (const auto& read : env.reads()) {
      if (!read.meta && read.tile == tile) return &read;
    }
    return nullptr;
  }

 private:
  std::set<uint32_t> sets_;
};

// basic service

void test_first_access(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  env.traffic.valid_rate = 1.0;
  for (int round = 0; round < 3; round++) {
    if (!env.power_up(round == 0 ? 8 : 1 + round)) return;
    uint64_t first = slice.ask(1, slice.tile(1), 0, 0, 0);
    for (uint32_t l1 = 1; l1 < 4; l1++) slice.ask(1, slice.tile(1), l1 & 1, l1 >> 1, l1);
    env.drain();
    const Record& record = env.record(first);
    std::printf("  first request after the walk offered at clock %llu, taken at clock %llu\n",
                static_cast<unsigned long long>(env.enable_cycle()),
                static_cast<unsigned long long>(record.accepted));
    slice.expect(record.answered != kNever, "the request offered in the first clock after the walk was not answered");
  }
  env.check_counters();
}

void test_misses(Slice& slice) {
  SliceEnv& env = slice.env;
  for (uint32_t slot = 1; slot <= 3; slot++) slice.surface(slot, slot - 1);
  if (!slice.start({1, 2, 3})) return;

  std::vector<uint32_t> tiles;
  for (int index = 0; index < 240; index++) {
    uint32_t slot = 1 + index % 3;
    uint32_t tile = slice.tile(slot);
    tiles.push_back(tile);
    slice.ask(slot, tile, env.below(2), env.below(2), env.below(kL1s));
  }
  env.drain();
  for (auto tile : tiles) {
    if (env.reads_of(tile) != 1) {
      slice.expect(false, text("tile 0x%llx requested once: expected one read, seen %u (Memory reads)",
                               static_cast<unsigned long long>(uint64_t(tile) << 8), env.reads_of(tile)));
      break;
    }
  }
  env.check_counters();
}

void test_hit_after_fill(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  if (!slice.start({1})) return;

  std::vector<uint32_t> tiles;
  for (int index = 0; index < 16; index++) {
    tiles.push_back(slice.tile(1));
    slice.ask(1, tiles.back(), 0, 0, 0);
  }
  env.drain();
  env.run(100);
  for (auto tile : tiles) {
    for (uint32_t part = 0; part < 4; part++) slice.ask(1, tile, part >> 1, part & 1, 1 + part);
  }
  env.drain();

  slice.expect(slice.reads_of(tiles) == tiles.size(),
               text("16 tiles filled, then every sector asked again: expected 16 reads, seen %u (Lines and misses)",
                    slice.reads_of(tiles)));
  slice.expect(env.stat_hits(0) == 64 && env.stat_misses(0) == 16,
               text("expected 64 hits and 16 misses, seen %u and %u (Statistics)", env.stat_hits(0),
                    env.stat_misses(0)));
  env.check_counters();
}

// twelve tiles, each asked in one burst, must each be read once
void merge_burst(Slice& slice, const char* stimulus, const std::function<void(int, uint32_t)>& ask_tile) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  env.traffic.valid_rate = 1.0;
  if (!slice.start({1})) return;

  std::vector<uint32_t> tiles;
  for (int index = 0; index < 12; index++) {
    tiles.push_back(slice.tile(1));
    ask_tile(index, tiles.back());
  }
  env.drain();
  for (auto tile : tiles) {
    slice.expect(env.reads_of(tile) == 1,
                 text("%s 0x%llx within the read latency: expected one read, seen %u (Where requests meet)", stimulus,
                      static_cast<unsigned long long>(uint64_t(tile) << 8), env.reads_of(tile)));
  }
  env.check_counters();
}

void test_merge_l1s(Slice& slice) {
  merge_burst(slice, "eight L1s on tile", [&](int, uint32_t tile) {
    uint32_t line = slice.env.below(2);
    uint32_t sector = slice.env.below(2);
    for (uint32_t l1 = 0; l1 < kL1s; l1++) slice.ask(1, tile, line, sector, l1);
  });
}

void test_merge_lines(Slice& slice) {
  merge_burst(slice, "both lines of tile", [&](int index, uint32_t tile) {
    uint32_t l1 = slice.env.below(kL1s);
    for (uint32_t part = 0; part < 4; part++) slice.ask(1, tile, part >> 1, part & 1, index % 2 ? l1 : (l1 + part) % kL1s);
  });
}

// versions

void test_sibling_version(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  if (!env.power_up()) return;

  // sibling resident under the older version
  slice.commit(1, 1);
  uint32_t resident = slice.tile(1);
  slice.ask_drained(1, resident, 0, 0, 0);
  env.rewrite_tile(resident);
  slice.commit(1, 2);
  slice.ask_drained(1, resident, 1, 0, 1);
  slice.ask(1, resident, 0, 1, 2);
  env.drain();
  slice.expect_reads(resident, 2,
                     "line 0 under v1, then line 1 and line 0 under v2: expected 2 reads, seen %u (Where requests "
                     "meet)");

  // sibling in flight under the older version
  slice.commit(1, 3);
  uint32_t flying = slice.tile(1);
  slice.fixed_memory(600);
  slice.ask(1, flying, 0, 0, 0);
  env.wait_until([&] { return env.reads_of(flying) == 1; }, 2000);
  slice.memory_latency(100, 300);
  slice.commit(1, 4);
  env.rewrite_tile(flying);
  slice.commit(1, 5);
  uint64_t sibling = slice.ask(1, flying, 1, 1, 1);
  env.wait_until([&] { return env.answered(sibling); }, 2000);
  const ReadInfo* first = slice.first_read(flying);
  slice.expect(first && first->finished == kNever,
               "the v3 read of the tile finished before its sibling line under v5 was answered, stimulus lost its aim");
  env.drain();
  slice.ask_drained(1, flying, 0, 1, 2);
  slice.expect_reads(flying, 2,
                     "line 0 in flight under v3, line 1 then line 0 under v5: expected 2 reads, seen %u (Where "
                     "requests meet)");
  env.check_counters();
}

void test_version_race(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  slice.fixed_memory(150);
  env.memory.config.beat_rate = 1.0;
  env.traffic.valid_rate = 1.0;
  if (!env.power_up()) return;

  uint32_t version = 1;
  for (uint32_t offset = 0; offset < 20; offset++) {
    slice.commit(1, version);
    uint32_t tile = slice.tile(1);
    int beats_seen = 0;
    uint64_t last_beat = kNever;
    env.on_beat = [&](const ReadInfo& read, uint32_t beat) {
      if (read.tile != tile) return;
      beats_seen = int(beat) + 1;
      if (beat == 7) last_beat = env.bench.cycle();
    };
    slice.ask(1, tile, 0, 0, 0);
    slice.ask(1, tile, 1, 1, 1);

    // the commit lands on one beat of the fill, or up to twelve clocks after its last beat
    if (offset < 8) {
      env.wait_until([&] { return beats_seen > int(offset); }, 2000);
    } else {
      env.wait_until([&] { return last_beat != kNever && env.bench.cycle() >= last_beat + (offset - 7) * 2; }, 2000);
    }
    // the old read no longer belongs to the current version, so the surface may be rewritten
    env.commit(1, version + 1);
    env.run(3);
    env.rewrite_tile(tile);
    version += 2;
    env.commit(1, version);
    env.run(3);
    slice.ask(1, tile, 0, 0, 2);
    slice.ask(1, tile, 1, 1, 3);
    env.drain();
    slice.ask(1, tile, 0, 1, 4);
    slice.ask(1, tile, 1, 0, 4);
    env.drain();
    slice.expect(env.reads_of(tile) == 2,
                 text("commit at offset %u of a fill: expected one read per version and hits afterwards, seen %u reads",
                      offset, env.reads_of(tile)));
    env.on_beat = nullptr;
    version++;
  }
  env.check_counters();
}

void test_version_reuse(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  env.traffic.watchdog = 12000;
  if (!env.power_up()) return;

  slice.commit(1, 5);
  uint32_t tile = slice.tile(1);
  slice.fixed_memory(3000);
  uint64_t old_request = slice.ask(1, tile, 0, 0, 0);
  env.wait_until([&] { return env.reads_of(tile) == 1; }, 1000);
  slice.memory_latency(100, 300);

  slice.commit(1, 6);
  env.rewrite_tile(tile);
  slice.commit(1, 5);
  uint64_t line0 = slice.ask(1, tile, 0, 0, 1);
  uint64_t line1 = slice.ask(1, tile, 1, 0, 2);
  env.wait_until([&] { return env.answered(line0) && env.answered(line1); }, 2000);
  slice.expect(!env.answered(old_request), "the first v5 request was answered before the new v5 requests, stimulus lost its aim");
  slice.expect_reads(tile, 2,
                     "v5 again after a rewrite with the first v5 read outstanding: expected a second read, seen %u "
                     "reads (Lines and misses)");
  env.drain(10000);

  slice.ask(1, tile, 0, 1, 3);
  slice.ask(1, tile, 1, 1, 3);
  env.drain();
  slice.expect_reads(tile, 2, "v5 asked again after both reads: expected hits on the new lines, seen %u reads");
  env.check_counters();
}

void test_outdated_request(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  env.traffic.valid_rate = 1.0;
  if (!slice.start({1})) return;

  auto outdated = [&](uint32_t tile, uint32_t line, uint32_t sector, uint32_t l1) {
    Request request = env.make_request(1, tile, line, sector, l1);
    request.outdated = true;
    return env.send(request);
  };

  uint32_t resident = slice.tile(1);
  slice.ask_drained(1, resident, 0, 0, 0);
  outdated(resident, 0, 0, 1);
  env.drain();
  slice.expect_reads(resident, 2,
                     "outdated request on a resident line: expected a read, seen %u reads in all (Outdated quads)");

  uint32_t pair = slice.tile(1);
  outdated(pair, 0, 0, 0);
  outdated(pair, 0, 0, 1);
  env.drain();
  slice.ask_drained(1, pair, 1, 0, 2);
  slice.expect_reads(pair, 3, "two outdated requests, then a normal one: expected 3 reads, seen %u (Outdated quads)");

  uint32_t shared = slice.tile(1);
  slice.ask(1, shared, 0, 0, 0);
  outdated(shared, 0, 1, 1);
  env.drain();
  slice.expect_reads(shared, 2, "normal and outdated request on one tile: expected 2 reads, seen %u (Outdated quads)");
  env.check_counters();
}

// allocation

void test_partition_mask(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.way_masks(1, 0x000F, {{2, 0x00F0}, {3, 0xFF00}, {4, 0x0000}});
  for (uint32_t slot = 2; slot <= 4; slot++) slice.surface(slot, slot);
  if (!slice.start({2, 3, 4})) return;

  uint32_t set = slice.fresh_set();
  std::vector<uint32_t> owner = slice.fresh_tiles(3, 8, int(set));
  slice.ask_each(3, owner, 0, 0);
  slice.ask_each(3, owner, 1, 1);
  slice.expect(slice.reads_of(owner) == 8,
               text("context 3 put 8 lines of one set in its 8 ways: expected all to stay, seen %u reads for 8 tiles",
                    slice.reads_of(owner)));

  std::vector<uint32_t> intruder = slice.fresh_tiles(2, 12, int(set));
  slice.ask_each(2, intruder, 0, 2);
  uint32_t before = slice.reads_of(intruder);
  slice.ask_each(2, intruder, 1, 3);
  uint32_t hits = 12 - (slice.reads_of(intruder) - before);
  slice.expect(hits <= 4, text("context 2 with 4 ways re-read 12 lines of one set: expected at most 4 hits, seen %u "
                               "(Partitioning)", hits));

  uint32_t empty = slice.tile(4, int(set));
  slice.ask_drained(4, empty, 0, 0, 4);
  slice.ask(4, empty, 0, 1, 5);
  env.drain();
  slice.expect_reads(empty, 2,
                     "context 4 with an empty mask asked one line twice: expected 2 reads, seen %u (Partitioning)");

  uint32_t reads = slice.reads_of(owner);
  slice.ask_each(3, owner, 0, 6);
  slice.expect(slice.reads_of(owner) == reads,
               text("after contexts 2 and 4 used the set, context 3 lines were re-read: expected all hits, seen %u "
                    "reads (Partitioning)", slice.reads_of(owner) - reads));
  env.check_counters();
}

void test_stereo_union(Slice& slice) {
  SliceEnv& env = slice.env;
  env.config.stereo_a = 5;
  env.config.stereo_b = 6;
  slice.way_masks(2, 0x0000, {{5, 0x000F}, {6, 0x00F0}, {7, 0xFF00}});
  for (uint32_t slot = 5; slot <= 7; slot++) slice.surface(slot, slot);
  if (!slice.start({5, 6, 7})) return;

  uint32_t set = slice.fresh_set();
  std::vector<uint32_t> other = slice.fresh_tiles(7, 8, int(set));
  std::vector<uint32_t> left = slice.fresh_tiles(5, 8, int(set));
  std::vector<uint32_t> right = slice.fresh_tiles(6, 4, int(set));

  slice.ask_each(7, other, 0, 0);
  slice.ask_each(5, left, 0, 1);
  uint32_t reads = slice.reads_of(left);
  slice.ask_each(5, left, 1, 2);
  slice.expect(slice.reads_of(left) == reads,
               text("stereo context 5 put 8 lines in one set: expected all 8 to fit the union of both masks, seen %u "
                    "misses on re-read (Partitioning)", slice.reads_of(left) - reads));

  slice.ask_each(6, right, 0, 3);
  reads = slice.reads_of(other);
  slice.ask_each(7, other, 1, 4);
  slice.expect(slice.reads_of(other) == reads,
               text("stereo contexts filled the set: expected context 7 lines untouched, seen %u misses (Partitioning)",
                    slice.reads_of(other) - reads));
  env.check_counters();
}

void test_victim_order(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.partition(1, 0x0F00);
  slice.surface(1, 1);
  if (!slice.start({1})) return;

  uint32_t set = slice.fresh_set();
  std::vector<uint32_t> first = slice.fresh_tiles(1, 4, int(set));
  slice.ask_each(1, first, 0, 0);
  for (int again = 0; again < 3; again++) slice.ask_each(1, {first[0]}, 1, 1);

  std::vector<uint32_t> stream = slice.fresh_tiles(1, 3, int(set));
  slice.ask_each(1, stream, 0, 2);
  slice.ask_each(1, {first[0]}, 0, 3);
  slice.expect(env.reads_of(first[0]) == 1,
               "a line hit three times was evicted by three lines used once in its 4-way mask (RRIP replacement)");
  env.check_counters();
}

void test_victim_stale_first(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.partition(1, 0x00F0);
  slice.surface(5, 1);
  slice.surface(6, 1);
  if (!slice.start({5, 6})) return;

  uint32_t set = slice.fresh_set();
  std::vector<uint32_t> kept = slice.fresh_tiles(6, 3, int(set));
  uint32_t bumped = slice.tile(5, int(set));
  slice.ask_each(6, kept, 0, 0);
  slice.ask_each(5, {bumped}, 0, 0);
  slice.ask_each(6, kept, 1, 1);
  for (int again = 0; again < 3; again++) slice.ask_each(5, {bumped}, 1, 1);

  env.rewrite_tile(bumped);
  slice.commit(5, 2);
  slice.ask_each(5, {bumped}, 0, 2);
  uint32_t reads = slice.reads_of(kept);
  slice.ask_each(6, kept, 0, 3);
  slice.expect(slice.reads_of(kept) == reads,
               text("a line went stale in a full 4-way mask and its new version was installed: expected the stale line "
                    "to be the victim, seen %u of 3 current lines evicted (stale lines evicted first)",
                    slice.reads_of(kept) - reads));
  env.check_counters();
}

void test_retry_store(Slice& slice) {
  SliceEnv& env = slice.env;
  env.config.quota[2] = 1;
  env.apply_config();
  slice.surface(2, 2);
  slice.surface(3, 3);
  env.traffic.valid_rate = 0.9;
  if (!slice.start({2, 3})) return;

  std::vector<uint64_t> others;
  for (int index = 0; index < 48; index++) {
    slice.ask(2, slice.tile(2), env.below(2), env.below(2), env.below(kL1s));
    if (index % 2 == 0) others.push_back(slice.ask(3, slice.tile(3), env.below(2), env.below(2), env.below(kL1s)));
  }
  env.drain();

  uint64_t worst = slice.worst_latency(others);
  std::printf("  context 2 blocked for %llu clocks, context 3 worst latency %llu clocks\n",
              static_cast<unsigned long long>(env.blocked_clocks(2)), static_cast<unsigned long long>(worst));
  slice.expect(env.blocked_clocks(2) > 0, "context 2 with quota 1 was never blocked, stimulus lost its aim");
  slice.expect(env.blocked_clocks(3) == 0,
               text("context 3 blocked for %llu clocks while only context 2 waited (MSHR quotas and floors)",
                    static_cast<unsigned long long>(env.blocked_clocks(3))));
  slice.expect(worst <= 500, text("context 3 worst latency %llu clocks beside a blocked context, expected at most 500 "
                                  "(Requests of other contexts are not delayed)",
                                  static_cast<unsigned long long>(worst)));
  env.check_counters();
}

void test_floor_reserve(Slice& slice) {
  SliceEnv& env = slice.env;
  env.config.floor[1] = 16;
  env.config.beat_cap = 512;
  env.apply_config();
  slice.memory_latency(250, 300);
  slice.surface(0, 0);
  slice.surface(1, 1);
  if (!slice.start({0, 1})) return;

  for (int index = 0; index < 200; index++) slice.ask(0, slice.tile(0), env.below(2), env.below(2), index % kL1s);
  env.wait_until([&] { return env.blocked(0); }, 2000);
  for (int index = 0; index < 16; index++) slice.ask(1, slice.tile(1), 0, 0, index % kL1s);
  env.wait_until([&] { return env.outstanding(1) == 0; }, 4000);
  env.drain();

  std::printf("  context 0 peak %u entries reading, context 1 peak %u\n", env.peak_ids(0), env.peak_ids(1));
  slice.expect(env.blocked_clocks(1) == 0,
               text("context 1 with a floor of 16 sent 16 requests while context 0 streamed: expected no block, seen %llu "
                    "blocked clocks (MSHR quotas and floors)",
                    static_cast<unsigned long long>(env.blocked_clocks(1))));
  env.check_counters();
}

// memory errors

void test_error_mid_burst(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  env.memory.config.beat_rate = 0.25;
  slice.memory_latency(120, 160);
  env.traffic.valid_rate = 1.0;
  env.traffic.fill_ready_rate = 1.0;
  if (!slice.start({1})) return;

  const int error_beats[] = {0, 2, 3, 4, 6, 7};
  int served = 0;
  for (int round = 0; round < 6; round++) {
    int error_beat = error_beats[round];
    uint32_t tile = slice.tile(1);
    ctc::AxiErrorRule rule;
    rule.first = uint64_t(tile) << 8;
    rule.last = rule.first + kTileBytes - 1;
    rule.resp = round % 2 ? ctc::kRespDecErr : ctc::kRespSlvErr;
    rule.beat = error_beat;
    env.memory.add_error(rule);

    std::vector<uint64_t> targets;
    for (uint32_t l1 = 0; l1 < 4; l1++) {
      for (uint32_t part = 0; part < 4; part++) targets.push_back(slice.ask(1, tile, part >> 1, part & 1, l1));
    }
    for (int index = 0; index < 12; index++) slice.ask(1, slice.tile(1), env.below(2), env.below(2), 4 + index % 4);
    env.drain();

    const ReadInfo* failed = nullptr;
    for (const auto& read : env.reads()) {
      if (read.tile == tile) failed = &read;
    }
    if (!slice.expect(failed && failed->error_at != kNever, "the injected error beat was not delivered")) return;
    for (auto serial : targets) {
      const Record& record = env.record(serial);
      bool late_sector = int(record.request.first_beat()) + 1 >= error_beat;
      if (record.accepted < failed->error_at && late_sector && !record.error) {
        slice.expect(false, "stimulus " + env.describe(record.request) +
                                text(" waiting on a read that failed at beat %d: expected an error, seen data "
                                     "(Memory reads)", error_beat));
      }
      served += !record.error;
    }

    uint32_t reads = env.reads_of(tile);
    for (uint32_t part = 0; part < 4; part++) slice.ask(1, tile, part >> 1, part & 1, 5);
    env.drain();
    slice.expect(env.reads_of(tile) == reads + 1,
                 text("tile asked again after a failed read: expected one new read, seen %u (Memory reads)",
                      env.reads_of(tile) - reads));
  }
  std::printf("  %d targets served with data ahead of the error beat\n", served);
  env.check_counters();
}

// random traffic over several contexts, versions and partition settings
void random_traffic(Slice& slice, int count, double error_rate, int resets, double fill_ready_rate = 0.6) {
  SliceEnv& env = slice.env;
  const uint32_t slots = 6;
  for (uint32_t slot = 0; slot < slots; slot++) slice.surface(slot, slot % 4);
  env.config.quota[0] = 40;
  env.config.floor[1] = 8;
  env.config.quota[2] = 12;
  env.config.floor[2] = 4;
  env.config.weight[1] = 3;
  env.config.weight[3] = 7;
  env.config.beat_cap = 128;
  env.config.tb_rate[3] = 128;
  env.config.tb_depth[3] = 64;
  env.apply_config();
  env.memory.config.error_rate = error_rate;
  env.traffic.valid_rate = 0.7;
  env.traffic.fill_ready_rate = fill_ready_rate;
  if (!env.power_up()) return;

  std::vector<std::vector<uint32_t>> tiles(slots);
  for (uint32_t slot = 0; slot < slots; slot++) {
    for (int index = 0; index < 400; index++) tiles[slot].push_back(slice.tile(slot));
  }
  std::vector<uint32_t> all_slots;
  for (uint32_t slot = 0; slot < slots; slot++) all_slots.push_back(slot);
  slice.first_versions(all_slots);

  int next_reset = resets ? count / (resets + 1) : count + 1;
  int bump_slot = -1;
  for (int sent = 0; sent < count && !env.stalled();) {
    if (sent == next_reset) {
      env.run(env.below(400));
      env.reset(1 + env.below(6));

      // offered in the first clock after the walk, under the version the reset left
      for (uint32_t l1 = 0; l1 < 2; l1++) {
        env.send(env.make_request(l1, tiles[l1][env.below(64)], env.below(2), env.below(2), l1));
      }
      slice.first_versions(all_slots);
      next_reset += count / (resets + 1);
      bump_slot = -1;
    }

    // a version bump waits for the slot's requests, rewrites some of its tiles, then commits
    if (bump_slot < 0 && sent % 500 == 499) bump_slot = int(env.below(slots));
    if (bump_slot >= 0 && env.outstanding_slot(uint32_t(bump_slot), env.version(uint32_t(bump_slot))) == 0) {
      uint32_t slot = uint32_t(bump_slot);
      for (int index = 0; index < 16; index++) env.rewrite_tile(tiles[slot][env.below(64)]);
      env.commit(slot, (env.version(slot) + 1) & 0xFF);
      env.run(3);
      bump_slot = -1;
    }

    if (sent % 700 == 350) {
      env.config.part_mode = env.below(3);
      env.config.stereo_a = 0;
      env.config.stereo_b = 1;
      for (int ctx = 0; ctx < kContexts; ctx++) env.config.way_mask[ctx] = env.below(0x10000) | (1u << ctx);
      env.apply_config();
    }

    if (env.outstanding() < 96) {
      uint32_t slot = env.below(slots);
      if (int(slot) == bump_slot) continue;
      uint32_t pick = env.chance(0.8) ? env.below(64) : env.below(400);
      Request request = env.make_request(slot, tiles[slot][pick], env.below(2), env.below(2), env.below(kL1s));
      request.outdated = env.chance(0.03);
      env.send(request);
      sent++;
    }
    env.step();
  }
  env.drain();
  env.check_counters();
}

void test_error_random(Slice& slice) { random_traffic(slice, 5000, 0.05, 0); }
void test_random(Slice& slice) { random_traffic(slice, 10000, 0.0, 0); }
void test_random_open_fill(Slice& slice) { random_traffic(slice, 6000, 0.02, 1, 1.0); }
void test_reset_traffic(Slice& slice) { random_traffic(slice, 4000, 0.01, 2); }

// memory port

void test_beat_cap(Slice& slice) {
  SliceEnv& env = slice.env;
  for (uint32_t slot = 0; slot < 4; slot++) slice.surface(slot, slot);
  env.traffic.valid_rate = 1.0;
  if (!slice.start({0, 1, 2, 3})) return;

  uint32_t peak = 0;
  env.on_read = [&](const ReadInfo&) { peak = std::max(peak, env.memory.outstanding_beats()); };
  for (uint32_t cap : {8u, 16u, 100u, 512u}) {
    env.config.beat_cap = cap;
    env.apply_config();
    env.run(16);
    peak = 0;
    for (int index = 0; index < 96; index++) {
      uint32_t slot = index % 4;
      slice.ask(slot, slice.tile(slot), env.below(2), env.below(2), index % kL1s);
    }
    env.drain();
    std::printf("  beat cap %u: peak %u beats outstanding\n", cap, peak);
    slice.expect(peak <= cap, text("beat cap %u: %u beats outstanding (Memory reads)", cap, peak));
  }

  // cap lowered under load, the memory model holds the old cap for the 8 clocks a setting may take
  for (int index = 0; index < 96; index++) {
    uint32_t slot = index % 4;
    slice.ask(slot, slice.tile(slot), env.below(2), env.below(2), index % kL1s);
  }
  env.wait_until([&] { return env.memory.outstanding_beats() >= 256; }, 2000);
  uint32_t in_flight = env.memory.outstanding_beats();
  env.config.beat_cap = 16;
  env.apply_config();
  env.memory.config.beat_cap = 512;
  env.run(8);
  env.memory.config.beat_cap = 16;
  env.drain();
  std::printf("  cap lowered from 512 to 16 with %u beats in flight\n", in_flight);
  env.check_counters();
}

void test_token_bucket(Slice& slice) {
  SliceEnv& env = slice.env;
  const uint32_t rate = 32;
  const uint32_t depth = 16;
  env.config.tb_rate[1] = rate;
  env.config.tb_depth[1] = depth;
  env.config.quota[1] = 16;
  env.apply_config();
  slice.surface(1, 1);
  slice.surface(2, 2);
  env.traffic.watchdog = 2000;
  if (!slice.start({1, 2})) return;

  uint64_t origin = env.bench.cycle();
  uint64_t issued = 0;
  uint64_t first = kNever;
  uint64_t last = 0;
  env.on_read = [&](const ReadInfo& read) {
    if (read.ctx != 1) return;
    issued += read.beats;
    uint64_t now = env.bench.cycle();
    if (first == kNever) first = now;
    last = now;
    uint64_t allowed = depth + (now - origin) * rate / 256;
    if (issued > allowed) {
      env.fail(text("context 1 at %u/256 beat per clock, depth %u: %llu beats issued by clock %llu, allowed %llu "
                    "(Weights and bandwidth)", rate, depth, static_cast<unsigned long long>(issued),
                    static_cast<unsigned long long>(now - origin), static_cast<unsigned long long>(allowed)));
    }
  };

  std::vector<uint64_t> others;
  for (int index = 0; index < 48; index++) {
    slice.ask(1, slice.tile(1), env.below(2), env.below(2), index % kL1s);
    others.push_back(slice.ask(2, slice.tile(2), env.below(2), env.below(2), (index + 3) % kL1s));
  }
  env.drain();

  double achieved = last > first ? double(issued - 8) / double(last - first) : 0.0;
  uint64_t worst = slice.worst_latency(others);
  std::printf("  context 1 drew %.4f beats per clock against %.4f, context 2 worst latency %llu\n", achieved,
              rate / 256.0, static_cast<unsigned long long>(worst));
  slice.expect(achieved >= 0.8 * rate / 256.0,
               text("context 1 drew %.4f beats per clock, expected close to %.4f (Weights and bandwidth)", achieved,
                    rate / 256.0));
  slice.expect(worst <= 800, text("context 2 worst latency %llu beside a throttled context (Weights and bandwidth)",
                                  static_cast<unsigned long long>(worst)));
  env.check_counters();
}

void test_port_weights(Slice& slice) {
  SliceEnv& env = slice.env;
  env.config.weight[1] = 3;
  env.config.weight[2] = 1;
  env.config.quota[1] = 32;
  env.config.quota[2] = 32;
  env.config.beat_cap = 64;
  env.apply_config();
  slice.surface(1, 1);
  slice.surface(2, 2);
  env.traffic.valid_rate = 1.0;
  env.traffic.fill_ready_rate = 1.0;
  if (!slice.start({1, 2})) return;

  uint64_t counted[kContexts] = {};
  uint64_t since_low = 0;
  uint64_t worst_gap = 0;
  env.on_read = [&](const ReadInfo& read) {
    if (env.outstanding(1) < 40 || env.outstanding(2) < 40) return;
    counted[read.ctx] += read.beats;
    if (read.ctx == 2) {
      worst_gap = std::max(worst_gap, since_low);
      since_low = 0;
    } else {
      since_low += read.beats;
    }
  };
  for (int index = 0; index < 240; index++) {
    slice.ask(1, slice.tile(1), env.below(2), env.below(2), index % kL1s);
    slice.ask(2, slice.tile(2), env.below(2), env.below(2), (index + 4) % kL1s);
  }
  env.drain();

  double total = double(counted[1] + counted[2]);
  double share = total > 0 ? counted[1] / total : 0.0;
  std::printf("  weights 3:1 over %.0f beats: context 1 share %.3f, worst run of context 1 between context 2 reads %llu "
              "beats\n", total, share, static_cast<unsigned long long>(worst_gap));
  slice.expect(total >= 1000, "fewer than 1000 beats issued with both contexts backlogged, stimulus lost its aim");
  slice.expect(share >= 0.75 * 0.95 && share <= 0.75 * 1.05,
               text("weights 3:1: expected a share of 0.750 for context 1, seen %.3f (Weights and bandwidth)", share));
  uint64_t bound = 0;
  for (int ctx = 0; ctx < kContexts; ctx++) bound += ctx == 2 ? 0 : 8 * env.config.weight[ctx] + 7;
  slice.expect(worst_gap <= bound, text("context 2 waited behind %llu beats of context 1, bound %llu (Progress bound)",
                                        static_cast<unsigned long long>(worst_gap),
                                        static_cast<unsigned long long>(bound)));
  env.check_counters();
}

void test_bandwidth(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  slice.aimed(128);
  env.traffic.fill_ready_rate = 1.0;
  if (!slice.start({1})) return;

  uint64_t first_beat = kNever;
  uint64_t window_start = 0;
  uint64_t window_beats = 0;
  const uint64_t warmup = 300;
  const uint64_t window = 3000;
  env.on_beat = [&](const ReadInfo&, uint32_t) {
    uint64_t now = env.bench.cycle();
    if (first_beat == kNever) {
      first_beat = now;
      window_start = now + warmup;
    }
    if (now >= window_start && now < window_start + window) window_beats++;
  };
  for (int index = 0; index < 600; index++) {
    uint32_t tile = slice.tile(1);
    for (uint32_t part = 0; part < 4; part++) slice.ask(1, tile, part >> 1, part & 1, (index * 4 + part) % kL1s);
  }
  env.drain();

  double rate = double(window_beats) / double(window);
  std::printf("  memory latency 128, all misses: %.3f beats per clock (%.1f bytes per clock)\n", rate, rate * 32);
  slice.expect(rate >= 0.9, text("all-miss stream at latency 128: %.3f beats per clock, expected at least 0.9 "
                                 "(32 bytes per clock per port)", rate));
  env.check_counters();
}

void test_install_race(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.partition(1, 0x000F);
  slice.surface(1, 1);
  slice.aimed(120);
  env.traffic.fill_ready_rate = 1.0;
  if (!slice.start({1})) return;

  for (uint32_t delay = 0; delay < 20; delay++) {
    uint32_t set = slice.fresh_set();
    std::vector<uint32_t> resident = slice.fresh_tiles(1, 4, int(set));
    uint32_t incoming = slice.tile(1, int(set));
    for (uint32_t index = 0; index < 4; index++) slice.ask(1, resident[index], 0, 0, index);
    env.drain();

    uint64_t last_beat = kNever;
    env.on_beat = [&](const ReadInfo& read, uint32_t beat) {
      if (read.tile == incoming && beat == 7) last_beat = env.bench.cycle();
    };
    slice.ask(1, incoming, 0, 0, 4);
    env.wait_until([&] { return last_beat != kNever && env.bench.cycle() >= last_beat + delay; }, 2000);
    for (uint32_t index = 0; index < 4; index++) slice.ask(1, resident[index], 0, 1, 5);
    env.drain();
    env.on_beat = nullptr;

    std::vector<uint32_t> all = resident;
    all.push_back(incoming);
    uint32_t reads = slice.reads_of(all);
    for (uint32_t index = 0; index < 5; index++) slice.ask(1, all[index], 0, 0, 6);
    env.drain();
    slice.expect(slice.reads_of(all) > reads,
                 "five lines of one set all stayed resident in a 4-way mask (Partitioning, or the set hash of the "
                 "stimulus no longer matches the design)");
  }
  env.check_counters();
}

// pipeline races from the protocol models

void test_merge_back_to_back(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  env.traffic.valid_rate = 1.0;
  if (!slice.start({1})) return;

  struct Shape {
    const char* name;
    uint32_t line[2];
    uint32_t sector[2];
    bool same_l1;
  };
  const Shape shapes[] = {
      {"two L1s on one sector", {0, 0}, {0, 0}, false},
      {"two L1s on both sectors of a line", {1, 1}, {0, 1}, false},
      {"one L1 on both lines", {0, 1}, {1, 0}, true},
      {"two L1s on both lines", {1, 0}, {1, 1}, false},
  };

  uint32_t misaimed = 0;
  for (uint32_t gap = 0; gap <= 2; gap++) {
    for (const auto& shape : shapes) {
      for (int repeat = 0; repeat < 4; repeat++) {
        uint32_t tile = slice.tile(1);
        uint32_t l1 = env.below(kL1s);
        uint32_t other = shape.same_l1 ? l1 : (l1 + 1 + env.below(kL1s - 1)) % kL1s;
        uint64_t first = slice.ask(1, tile, shape.line[0], shape.sector[0], l1);
        env.step();
        env.run(gap);
        uint64_t second = slice.ask(1, tile, shape.line[1], shape.sector[1], other);
        env.drain();

        const Record& head = env.record(first);
        const Record& tail = env.record(second);
        if (tail.accepted - head.accepted != gap + 1) misaimed++;
        slice.expect(env.answered(first) && env.answered(second),
                     text("%s, %u idle clocks apart: expected both requests answered", shape.name, gap));
        if (env.reads_of(tile) != 1) {
          slice.expect(false, text("stimulus %s on tile 0x%llx taken %llu clocks apart: expected one read, seen %u "
                                   "(Where requests meet)",
                                   shape.name, static_cast<unsigned long long>(uint64_t(tile) << 8),
                                   static_cast<unsigned long long>(tail.accepted - head.accepted),
                                   env.reads_of(tile)));
        }
      }
    }
  }
  slice.expect(misaimed == 0, text("%u pairs were not taken at their planned distance, stimulus lost its aim", misaimed));
  env.check_counters();
}

// Offsets are counted from the last beat of the first read to the clock the second request is taken.
void test_merge_late(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.surface(1, 0);
  slice.aimed(150);
  if (!env.power_up()) return;
  uint32_t version = 1;
  slice.commit(1, version);

  uint32_t tile = 0;
  uint64_t last_beat = kNever;
  env.on_beat = [&](const ReadInfo& read, uint32_t beat) {
    if (read.tile == tile && beat + 1 == read.beats && last_beat == kNever) last_beat = env.bench.cycle();
  };

  // clocks from sending a lone miss to the last beat of its read
  tile = slice.tile(1);
  uint64_t sent = env.bench.cycle();
  slice.ask_drained(1, tile, 0, 0, 0);
  uint64_t to_last = last_beat - sent;

  // a second L1 on the same tile around the end of the fill
  uint32_t misaimed = 0;
  std::set<int> held;
  for (double fill_ready : {1.0, 0.5}) {
    env.traffic.fill_ready_rate = fill_ready;
    for (int offset = -16; offset <= 16; offset++) {
      for (uint32_t sibling = 0; sibling < 2; sibling++) {
        tile = slice.tile(1);
        last_beat = kNever;
        sent = env.bench.cycle();
        uint64_t first = slice.ask(1, tile, 0, 0, 0);
        uint64_t when = sent + to_last + offset;
        env.wait_until([&] { return env.bench.cycle() >= when; }, 2000);
        uint64_t second = slice.ask(1, tile, sibling, sibling, 1 + env.below(kL1s - 1));
        env.drain();

        const Record& late = env.record(second);
        if (last_beat == kNever || int64_t(when - last_beat) != offset) {
          misaimed++;
        } else if (int64_t(late.accepted - last_beat) != offset) {
          held.insert(offset);
        }
        slice.expect(env.answered(first) && env.answered(second),
                     text("second request at offset %d: expected both requests answered", offset));
        if (env.reads_of(tile) != 1) {
          slice.expect(false, text("stimulus %s of tile 0x%llx from another L1 taken %d clocks from the last beat "
                                   "of the first read (fill ready %.1f): expected one read, seen %u (Where requests "
                                   "meet, Protocol rules)",
                                   sibling ? "line 1" : "the same sector", static_cast<unsigned long long>(uint64_t(tile) << 8),
                                   offset, fill_ready, env.reads_of(tile)));
        }
      }
    }
  }

  // a commit of the slot around the end of the fill, with the second request near it
  env.traffic.fill_ready_rate = 0.8;
  for (int offset = -8; offset <= 8; offset++) {
    for (int lag = -3; lag <= 3; lag++) {
      tile = slice.tile(1);
      last_beat = kNever;
      sent = env.bench.cycle();
      uint64_t first = slice.ask(1, tile, 0, 0, 0);
      uint64_t commit_at = sent + to_last + offset;
      uint64_t second_at = commit_at + lag;
      uint64_t second = kNever;
      uint32_t next = version % 255 + 1;
      while (env.bench.cycle() <= std::max(commit_at, second_at)) {
        if (env.bench.cycle() == commit_at) env.commit(1, next);
        if (env.bench.cycle() == second_at) second = slice.ask(1, tile, env.below(2), env.below(2), 1 + env.below(kL1s - 1));
        env.step();
      }
      version = next;
      env.drain();
      uint64_t after = slice.ask(1, tile, env.below(2), env.below(2), 1 + env.below(kL1s - 1));
      env.drain();

      slice.expect(env.answered(first) && env.answered(second) && env.answered(after),
                   text("commit at offset %d, second request %d clocks from it: expected every request answered",
                        offset, lag));
      if (env.reads_of(tile) > 3) {
        slice.expect(false, text("commit at offset %d, second request %d clocks from it, then a request of the new "
                                 "version: expected at most one read per version, seen %u (Lines and misses)",
                                 offset, lag, env.reads_of(tile)));
      }
    }
  }
  env.on_beat = nullptr;
  std::string offsets;
  for (int offset : held) offsets += " " + std::to_string(offset);
  std::printf("  offsets held off by s_req_ready:%s\n", offsets.empty() ? " none" : offsets.c_str());
  slice.expect(misaimed == 0, text("%u second requests were not offered at their planned offset, stimulus lost its aim",
                                   misaimed));
  env.check_counters();
}

// Installs cannot be seen at the ports, so the lookups are swept from the first last beat of two reads that end
// within a few clocks of each other. Even rounds leave room for both installs, odd rounds fill the 4-way mask so
// that each install evicts a line, and RRIP may then pick the other new line.
void test_sweep_distance(Slice& slice) {
  SliceEnv& env = slice.env;
  slice.partition(1, 0x000F);
  slice.surface(1, 1);
  slice.aimed(120);
  if (!slice.start({1})) return;

  uint32_t gaps[4] = {};
  for (int round = 0; round < 56; round++) {
    int offset = (round / 2) % 14;
    bool full = round & 1;
    env.traffic.fill_ready_rate = round < 28 ? 1.0 : 0.7;
    uint32_t set = slice.fresh_set();
    std::vector<uint32_t> resident;
    for (int index = 0; index < (full ? 4 : 2); index++) resident.push_back(slice.tile(1, int(set)));
    std::vector<uint32_t> incoming = {slice.tile(1, int(set)), slice.tile(1, int(set))};
    for (uint32_t index = 0; index < resident.size(); index++) slice.ask(1, resident[index], 0, 0, index);
    env.drain();

    uint64_t last_beat[2] = {kNever, kNever};
    env.on_beat = [&](const ReadInfo& read, uint32_t beat) {
      for (int which = 0; which < 2; which++) {
        if (read.tile == incoming[which] && beat + 1 == read.beats && last_beat[which] == kNever) {
          last_beat[which] = env.bench.cycle();
        }
      }
    };
    slice.ask(1, incoming[0], 0, 0, 4);
    slice.ask(1, incoming[1], 0, 0, 5);
    env.wait_until([&] {
      uint64_t first = std::min(last_beat[0], last_beat[1]);
      return first != kNever && env.bench.cycle() >= first + offset;
    }, 2000);

    // every line of the set, rotated so that each sees every distance
    std::vector<uint32_t> lines = incoming;
    lines.insert(lines.end(), resident.begin(), resident.end());
    std::rotate(lines.begin(), lines.begin() + round % lines.size(), lines.end());
    for (auto line : lines) slice.ask(1, line, 0, 1, 6);
    for (auto line : lines) slice.ask(1, line, 0, 0, 7);
    env.drain();
    env.on_beat = nullptr;

    int64_t apart = int64_t(last_beat[1] - last_beat[0]);
    if (apart >= -3 && apart <= 3) gaps[apart < 0 ? -apart : apart]++;
    uint32_t refetched = slice.reads_of(lines) - uint32_t(lines.size());
    uint32_t allowed = full ? 2 : 0;
    if (refetched > allowed) {
      slice.expect(false, text("stimulus two installs in set %u (%zu lines resident, 4-way mask) ending %lld clocks "
                               "apart, lookups of all %zu lines from %d clocks after the first last beat: expected at "
                               "most %u lines read again, seen %u (Protocol rules)",
                               set, resident.size(), static_cast<long long>(apart), lines.size(), offset, allowed,
                               refetched));
    }
  }
  std::printf("  last beats of the pair 1, 2 and 3 clocks apart in %u, %u and %u rounds\n", gaps[1], gaps[2],
              gaps[3]);
  slice.expect(gaps[1] > 0, "the two reads never ended in consecutive clocks, stimulus lost its aim");
  env.check_counters();
}

// compressed surfaces

TileBytes texels_for_width(SliceEnv& env, uint32_t total) {
  uint32_t widths[4] = {};
  for (uint32_t bit = 0; bit < total; bit++) widths[bit % 4]++;
  TileBytes raw;
  tile_format::texels_with_widths(widths, [&env](uint32_t limit) { return env.below(limit); }, raw.data());
  return raw;
}

class CompressedSurface {
 public:
  CompressedSurface(Slice& slice, uint32_t slot, uint32_t ctx = 0) : slice_(slice), slot_(slot) {
    slice.surface(slot, ctx, true);
    meta_base_ = kMetaRegion + slot * kMetaStride;
  }

  uint32_t tile(uint32_t index) const { return uint32_t(Slice::base(slot_) >> 8) + index; }
  uint64_t meta_line(uint32_t index) const { return (meta_base_ + index / 2) & ~uint64_t(31); }

  void set_code(uint32_t index, uint32_t code) {
    uint64_t address = meta_base_ + index / 2;
    uint8_t byte = slice_.env.image.read_byte(address);
    byte = index & 1 ? uint8_t((byte & 0x0F) | code << 4) : uint8_t((byte & 0xF0) | code);
    slice_.env.image.write_byte(address, byte);
  }

  void place(uint32_t index, const CodedTile& coded) {
    set_code(index, coded.code);
    slice_.env.image.write(uint64_t(tile(index)) << 8, coded.payload.size(), coded.payload.data());
  }

  // texels of the given residual bits in all, coded by the testbench encoder
  void place_coded(uint32_t index, uint32_t total) { place(index, encode_tile(texels_for_width(slice_.env, total))); }

  void fail_meta_reads(uint32_t index, int count) {
    ctc::AxiErrorRule rule;
    rule.first = meta_line(index);
    rule.last = rule.first + 31;
    rule.resp = ctc::kRespSlvErr;
    rule.count = count;
    slice_.env.memory.add_error(rule);
  }

  void ask_all(uint32_t index, uint32_t l1) {
    for (uint32_t part = 0; part < 4; part++) slice_.ask(slot_, tile(index), part >> 1, part & 1, l1);
  }

  uint64_t ask(uint32_t index, uint32_t part, uint32_t l1) {
    return slice_.ask(slot_, tile(index), part >> 1, part & 1, l1);
  }

  // tile 0 makes the metadata line resident before the others are asked together
  void ask_behind_first(uint32_t first, uint32_t last) {
    ask_all(0, 0);
    slice_.env.drain();
    for (uint32_t index = first; index <= last; index++) ask_all(index, index);
    slice_.env.drain();
  }

  uint32_t slot() const { return slot_; }

 private:
  Slice& slice_;
  uint32_t slot_;
  uint64_t meta_base_;
};

bool compressed_setup(Slice& slice) {
  slice.env.memory.config.allow_id_pair = true;
  return slice.start({9});
}

void test_comp_raw(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  for (uint32_t index = 0; index < 4; index++) surface.place_coded(index, 32);
  if (!compressed_setup(slice)) return;
  for (uint32_t index = 0; index < 4; index++) {
    surface.ask_all(index, index);
    env.drain();
  }
  for (uint32_t index = 0; index < 4; index++) {
    slice.expect(env.reads_of(surface.tile(index)) == 1,
                 text("raw-coded tile %u: expected one tile read, seen %u (Memory reads)", index,
                      env.reads_of(surface.tile(index))));
  }
  slice.expect(env.reads_of_meta(surface.meta_line(0)) == 1,
               text("four tiles of one metadata line: expected one metadata read, seen %u (Memory reads)",
                    env.reads_of_meta(surface.meta_line(0))));
  env.check_counters();
}

void test_comp_coded(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  if (!compressed_setup(slice)) return;

  surface.place_coded(0, 32);
  std::vector<uint32_t> codes;
  for (uint32_t code = 1; code <= 7; code++) {
    uint32_t total = code == 1 ? 3 : 4 * code - 1;
    TileBytes raw = texels_for_width(env, total);
    CodedTile coded = encode_tile(raw);
    TileBytes check;
    if (!decode_tile(coded.code, coded.payload.data(), 0, check) || check != raw || coded.code != code) {
      env.fail(text("testbench codec: widths %u did not round-trip as code %u", total, code));
      return;
    }
    surface.place(code, coded);
  }

  // cold metadata line, then one tile per code with the line resident
  surface.ask_behind_first(1, 7);
  for (uint32_t code = 1; code <= 7; code++) {
    uint32_t tile = surface.tile(code);
    bool sized = false;
    for (const auto& read : env.reads()) sized |= read.tile == tile && read.beats == code;
    slice.expect(env.reads_of(tile) == 1 && sized,
                 text("tile with code %u and resident metadata: expected one %u-beat read, seen %u reads (Memory reads)",
                      code, code, env.reads_of(tile)));
  }
  env.check_counters();
}

void test_comp_constant(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  if (!compressed_setup(slice)) return;
  surface.place_coded(0, 32);
  for (uint32_t index = 1; index < 6; index++) surface.set_code(index, kCodeConstant);
  surface.ask_behind_first(1, 5);
  for (uint32_t index = 1; index < 6; index++) {
    slice.expect(env.reads_of(surface.tile(index)) == 0,
                 text("constant tile %u with resident metadata: expected no read, seen %u (Memory reads)", index,
                      env.reads_of(surface.tile(index))));
  }
  env.check_counters();
}

void test_comp_decode_error(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  if (!compressed_setup(slice)) return;
  surface.place_coded(0, 32);
  surface.set_code(1, 9);
  surface.set_code(2, 15);
  const uint32_t wide[4] = {2, 2, 2, 2};
  surface.place(3, encode_with_widths(texels_for_width(env, 8), wide, 2));
  const uint32_t bad[4] = {9, 0, 0, 0};
  surface.place(4, encode_with_widths(texels_for_width(env, 0), bad, 1));
  surface.ask_behind_first(1, 4);
  for (uint32_t index = 1; index <= 2; index++) {
    slice.expect_reads(surface.tile(index), 0,
                       "reserved code with resident metadata: expected no tile read, seen %u (Lossless format)");
  }
  env.check_counters();
}

void test_comp_meta_error(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  if (!compressed_setup(slice)) return;
  for (uint32_t index = 0; index < 3; index++) surface.place_coded(index, 12);
  surface.fail_meta_reads(0, 1);
  for (uint32_t index = 0; index < 3; index++) surface.ask_all(index, index);
  env.drain();
  uint32_t errors = 0;
  for (size_t serial = 0; serial < env.requests(); serial++) errors += env.record(serial).error;
  slice.expect(errors == 12, text("SLVERR on the metadata read of three tiles: expected 12 errors, seen %u "
                                  "(Memory reads)", errors));
  env.check_counters();
}

const ReadInfo* meta_read_of(const SliceEnv& env, uint64_t line, size_t from = 0) {
  for (size_t index = from; index < env.reads().size(); index++) {
    const ReadInfo& read = env.reads()[index];
    if (read.meta && read.addr == line) return &read;
  }
  return nullptr;
}

void test_comp_constant_reads(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  if (!compressed_setup(slice)) return;
  for (uint32_t index = 0; index < 8; index++) surface.set_code(index, kCodeConstant);

  // metadata miss: the metadata beat, then the whole tile under the same ID
  surface.ask_all(0, 0);
  env.drain();
  const ReadInfo* meta = meta_read_of(env, surface.meta_line(0));
  const ReadInfo* data = nullptr;
  for (const auto& read : env.reads()) {
    if (!read.meta && read.tile == surface.tile(0)) data = &read;
  }
  bool paired = env.reads().size() == 2 && meta && data && meta->beats == 1 && data->beats == 8 &&
                meta->id == data->id && data->issued >= meta->issued;
  slice.expect(paired, text("constant tile on a cold metadata line: expected a 1-beat metadata read and an 8-beat "
                            "tile read behind it under the same ID, seen %zu reads (Memory reads)",
                            env.reads().size()));

  // metadata resident: no read at all
  size_t before = env.reads().size();
  for (uint32_t index = 1; index < 8; index++) surface.ask_all(index, index);
  env.drain();
  slice.expect(env.reads().size() == before,
               text("seven constant tiles with resident metadata: expected no AR transfer, seen %zu (Memory reads)",
                    env.reads().size() - before));
  env.check_counters();
}

void test_comp_sibling(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  surface.place_coded(0, 12);
  surface.place_coded(2, 16);
  surface.place_coded(4, 8);
  if (!compressed_setup(slice)) return;

  // sibling resident under the older version, the tile recoded in between
  surface.ask(0, 0, 0);
  env.drain();
  surface.place_coded(0, 24);
  slice.commit(9, 2);
  surface.ask(0, 2, 1);
  env.drain();
  surface.ask(0, 1, 2);
  env.drain();
  slice.expect_reads(surface.tile(0), 2,
                     "line 0 under v1, recoded, then line 1 and line 0 under v2: expected 2 tile reads, seen %u "
                     "(Where requests meet)");
  slice.expect(env.reads_of_meta(surface.meta_line(0)) == 2,
               text("metadata line read under v1, then asked under v2: expected 2 metadata reads, seen %u "
                    "(Versions)",
                    env.reads_of_meta(surface.meta_line(0))));

  // sibling in flight under the older version, once with the new version's metadata cold and once resident
  for (uint32_t round = 0; round < 2; round++) {
    uint32_t index = round == 0 ? 2 : 4;
    uint32_t version = 3 + 2 * round;
    slice.commit(9, version);
    slice.fixed_memory(1500);
    surface.ask(index, 0, 0);
    env.wait_until([&] { return env.reads_of(surface.tile(index)) == 1; }, 2000);
    slice.memory_latency(100, 300);
    slice.commit(9, version + 1);
    if (round == 1) {
      uint64_t warm = surface.ask(0, 0, 3);
      env.wait_until([&] { return env.answered(warm); }, 3000);
    }
    uint64_t sibling = surface.ask(index, 3, 1);
    env.wait_until([&] { return env.answered(sibling); }, 3000);
    const ReadInfo* first = slice.first_read(surface.tile(index));
    slice.expect(first && first->finished == kNever,
                 "the older version's read finished before its sibling line was answered, stimulus lost its aim");
    env.drain();
    surface.ask(index, 1, 2);
    env.drain();
    slice.expect(env.reads_of(surface.tile(index)) == 2,
                 text("line 0 in flight under v%u, line 1 then line 0 under v%u: expected 2 tile reads, seen %u "
                      "(Where requests meet)",
                      version, version + 1, env.reads_of(surface.tile(index))));
  }
  env.check_counters();
}

void test_comp_version_race(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  constexpr uint32_t kRounds = 16;
  constexpr int kLatency = 200;
  for (uint32_t round = 0; round < kRounds; round++) {
    for (uint32_t tile = 0; tile < 3; tile++) surface.place_coded(64 * round + 2 * tile, 10);
  }
  slice.fixed_memory(kLatency);
  env.memory.config.beat_rate = 1.0;
  env.traffic.valid_rate = 1.0;
  if (!compressed_setup(slice)) return;

  uint32_t version = 1;
  for (uint32_t round = 0; round < kRounds; round++) {
    uint32_t index = 64 * round;
    uint64_t line = surface.meta_line(index);
    surface.ask(index, 0, 0);
    if (!env.wait_until([&] { return meta_read_of(env, line) != nullptr; }, 2000)) return;

    // the commit lands from ten clocks before the metadata beat to twenty after it
    uint64_t target = meta_read_of(env, line)->issued + kLatency - 10 + 2 * round;
    env.wait_until([&] { return env.bench.cycle() >= target; }, 2000);
    env.commit(9, version + 1);
    env.run(3);
    surface.ask(index + 2, 1, 1);
    env.drain();
    surface.ask(index + 4, 2, 2);
    env.drain();
    slice.expect(env.reads_of_meta(line) == 2,
                 text("commit %d clocks from the v%u metadata beat, then two tiles of the line under v%u: expected "
                      "one metadata read per version, seen %u (Versions)",
                      int(2 * round) - 10, version, version + 1, env.reads_of_meta(line)));
    version++;
  }
  env.check_counters();
}

void test_comp_meta_partition(Slice& slice) {
  CompressedSurface compositor(slice, 9, 0);
  CompressedSurface streamer(slice, 10, 1);
  SliceEnv& env = slice.env;
  constexpr uint32_t kKept = 4;
  constexpr uint32_t kStream = 500;
  for (uint32_t line = 0; line < 2 * kKept; line++) {
    for (uint32_t tile = 0; tile < 4; tile++) compositor.place_coded(64 * line + tile, 6);
  }
  for (uint32_t line = 0; line < 2 * kStream; line++) streamer.set_code(64 * line, kCodeConstant);
  env.traffic.valid_rate = 1.0;
  if (!compressed_setup(slice)) return;
  slice.commit(10, 1);

  // few requests at a time, so every metadata line read has a place in flight and is installed
  auto stream = [&](uint32_t first) {
    for (uint32_t line = first; line < first + kStream && !env.stalled();) {
      if (env.outstanding() < 6) {
        streamer.ask(64 * line, env.below(4), 4 + line % 4);
        line++;
      }
      env.step();
    }
    env.drain();
  };
  // the compositor's lines, a stream over other lines, then other tiles of the compositor's lines
  auto round = [&](uint32_t first_line, uint32_t first_stream) {
    for (uint32_t line = first_line; line < first_line + kKept; line++) compositor.ask(64 * line, 0, 0);
    env.drain();
    stream(first_stream);
    uint32_t again = 0;
    for (uint32_t line = first_line; line < first_line + kKept; line++) {
      uint32_t before = env.reads_of_meta(compositor.meta_line(64 * line));
      compositor.ask(64 * line + 2, 1, 1);
      env.drain();
      again += env.reads_of_meta(compositor.meta_line(64 * line)) != before;
    }
    return again;
  };

  uint32_t shared = round(0, 0);
  std::printf("  shared mode: %u of %u compositor metadata lines read again after the stream\n", shared, kKept);
  slice.expect(shared > 0, "in shared mode the stream evicted no compositor metadata line, stimulus lost its aim");

  env.config.part_mode = 1;
  env.config.way_mask[0] = 0x000F;
  env.config.way_mask[1] = 0xFFF0;
  env.apply_config();
  env.run(16);
  uint32_t partitioned = round(kKept, kStream);
  std::printf("  partitioned mode: %u of %u compositor metadata lines read again after the stream\n", partitioned,
              kKept);
  slice.expect(partitioned == 0,
               text("compositor in ways 0x000F, streamer in 0xFFF0 over %u metadata lines: expected the compositor's "
                    "metadata lines kept, seen %u of %u read again (Partitioning)",
                    kStream, partitioned, kKept));
  env.check_counters();
}

void test_comp_meta_error_shared(Slice& slice) {
  CompressedSurface surface(slice, 9);
  SliceEnv& env = slice.env;
  slice.surface(1, 1);
  constexpr uint32_t kTiles = 6;
  for (uint32_t index = 0; index < kTiles; index++) {
    surface.place_coded(2 * index, 4 + 5 * index);
  }
  slice.memory_latency(150, 200);
  env.memory.config.beat_rate = 0.4;
  env.traffic.valid_rate = 1.0;
  if (!compressed_setup(slice)) return;
  slice.commit(1, 1);

  // a read under an ID with reads outstanding is allowed only behind a single metadata beat
  uint32_t reused = 0;
  env.on_read = [&](const ReadInfo& read) {
    for (const auto& other : env.reads()) {
      if (other.serial == read.serial || other.id != read.id || other.finished != kNever) continue;
      if (!(other.meta && other.beats == 1 && !read.meta)) reused++;
    }
  };

  surface.fail_meta_reads(0, -1);

  std::vector<uint64_t> waiting;
  for (uint32_t index = 0; index < kTiles; index++) {
    for (uint32_t part = 0; part < 4; part++) waiting.push_back(surface.ask(2 * index, part, index % 4));
    waiting.push_back(surface.ask(2 * index, env.below(4), 4 + index % 4));
  }
  // raw traffic beside it, so that freed IDs are wanted at once
  for (int count = 0; count < 80; count++) slice.ask(1, slice.tile(1), env.below(2), env.below(2), env.below(kL1s));
  env.drain();
  env.memory.clear_errors();

  uint32_t failed = 0;
  for (auto serial : waiting) failed += env.record(serial).error;
  slice.expect(failed == waiting.size(),
               text("SLVERR on the metadata line of %u tiles: expected all %zu waiting requests to fail, seen %u "
                    "(Memory reads)",
                    kTiles, waiting.size(), failed));
  slice.expect(reused == 0, text("an ID was issued again %u times before the last beat of a read under it "
                                 "(Memory reads)", reused));

  // nothing was installed: every tile and the metadata line are read again
  uint32_t meta_before = env.reads_of_meta(surface.meta_line(0));
  std::vector<uint32_t> before;
  for (uint32_t index = 0; index < kTiles; index++) before.push_back(env.reads_of(surface.tile(2 * index)));
  for (uint32_t index = 0; index < kTiles; index++) surface.ask_all(2 * index, index);
  env.drain();
  slice.expect(env.reads_of_meta(surface.meta_line(0)) > meta_before,
               "metadata line asked again after its read failed: expected a new metadata read, seen none "
               "(Memory reads)");
  for (uint32_t index = 0; index < kTiles; index++) {
    uint32_t again = env.reads_of(surface.tile(2 * index)) - before[index];
    slice.expect(again == 1, text("tile %u asked again after its metadata read failed: expected one new read, seen %u "
                                  "(Memory reads)",
                                  2 * index, again));
  }
  env.on_read = nullptr;
  env.check_counters();
}

void test_comp_reset(Slice& slice) {
  CompressedSurface first(slice, 9, 0);
  CompressedSurface second(slice, 10, 1);
  SliceEnv& env = slice.env;
  slice.surface(1, 2);
  constexpr uint32_t kTiles = 192;
  for (CompressedSurface* surface : {&first, &second}) {
    for (uint32_t index = 0; index < kTiles; index++) {
      uint32_t pick = env.below(10);
      if (pick == 0) {
        surface->set_code(index, kCodeConstant);
      } else {
        surface->place_coded(index, pick == 1 ? 32 : env.below(28));
      }
    }
  }
  std::vector<uint32_t> raw_tiles;
  for (int index = 0; index < 128; index++) raw_tiles.push_back(slice.tile(1));
  env.memory.config.allow_id_pair = true;
  env.traffic.valid_rate = 1.0;
  env.traffic.fill_ready_rate = 0.7;
  if (!env.power_up()) return;
  slice.first_versions({1, 9, 10});

  auto compressed_in_flight = [&] {
    for (const auto& read : env.reads()) {
      if (read.finished == kNever && (read.meta || read.tile >= uint32_t(Slice::base(9) >> 8))) return true;
    }
    return false;
  };
  auto send_one = [&] {
    uint32_t pick = env.below(3);
    if (pick == 0) return slice.ask(1, raw_tiles[env.below(raw_tiles.size())], env.below(2), env.below(2), env.below(kL1s));
    CompressedSurface& surface = pick == 1 ? first : second;
    return surface.ask(env.below(kTiles), env.below(4), env.below(kL1s));
  };

  uint32_t resets_in_flight = 0;
  std::vector<uint64_t> early;
  for (int round = 0; round < 4 && !env.stalled(); round++) {
    for (int sent = 0; sent < 600 && !env.stalled();) {
      if (env.outstanding() < 64) {
        send_one();
        sent++;
      }
      env.step();
    }
    if (round == 3) break;
    env.wait_until(compressed_in_flight, 2000);
    resets_in_flight += compressed_in_flight();
    env.reset(1 + int(env.below(6)));

    // offered in the first clock after the walk, under the version the reset left
    early.push_back(first.ask(env.below(kTiles), env.below(4), 0));
    slice.first_versions({1, 9, 10});
  }
  env.drain();
  for (auto serial : early) {
    std::printf("  request after the walk offered at clock %llu, taken at clock %llu\n",
                static_cast<unsigned long long>(env.record(serial).queued),
                static_cast<unsigned long long>(env.record(serial).accepted));
    slice.expect(env.answered(serial), "compressed request offered in the first clock after the walk was not answered");
  }
  std::printf("  %u resets with compressed reads in flight\n", resets_in_flight);
  slice.expect(resets_in_flight == 3, "a reset came with no compressed read in flight, stimulus lost its aim");
  env.check_counters();
}

const NamedTest<Slice> kTests[] = {
    {"l2-first-access", 11, test_first_access},
    {"l2-misses", 12, test_misses},
    {"l2-hit-after-fill", 13, test_hit_after_fill},
    {"l2-merge-l1s", 14, test_merge_l1s},
    {"l2-merge-lines", 15, test_merge_lines},
    {"l2-sibling-version", 16, test_sibling_version},
    {"l2-version-race", 17, test_version_race},
    {"l2-version-reuse", 18, test_version_reuse},
    {"l2-outdated-request", 19, test_outdated_request},
    {"l2-partition-mask", 20, test_partition_mask},
    {"l2-stereo-union", 21, test_stereo_union},
    {"l2-victim-order", 22, test_victim_order},
    {"l2-victim-stale-first", 23, test_victim_stale_first},
    {"l2-retry-store", 24, test_retry_store},
    {"l2-floor-reserve", 25, test_floor_reserve},
    {"l2-error-mid-burst", 26, test_error_mid_burst},
    {"l2-error-random", 27, test_error_random},
    {"l2-beat-cap", 28, test_beat_cap},
    {"l2-token-bucket", 29, test_token_bucket},
    {"l2-port-weights", 30, test_port_weights},
    {"l2-install-race", 31, test_install_race},
    {"l2-bandwidth", 32, test_bandwidth},
    {"l2-reset-traffic", 33, test_reset_traffic},
    {"l2-random", 34, test_random},
    {"l2-random-open-fill", 40, test_random_open_fill},
    {"l2-merge-back-to-back", 41, test_merge_back_to_back},
    {"l2-merge-late", 42, test_merge_late},
    {"l2-sweep-distance", 43, test_sweep_distance},
    {"l2-comp-raw", 35, test_comp_raw},
    {"l2-comp-coded", 36, test_comp_coded},
    {"l2-comp-constant", 37, test_comp_constant},
    {"l2-comp-decode-error", 38, test_comp_decode_error},
    {"l2-comp-meta-error", 39, test_comp_meta_error},
    {"l2-comp-constant-reads", 44, test_comp_constant_reads},
    {"l2-comp-sibling", 45, test_comp_sibling},
    {"l2-comp-version-race", 46, test_comp_version_race},
    {"l2-comp-meta-partition", 47, test_comp_meta_partition},
    {"l2-comp-meta-error-shared", 48, test_comp_meta_error_shared},
    {"l2-comp-reset", 49, test_comp_reset},
};

}  // namespace

int main(int argc, char** argv) {
  return run_test_list(argc, argv, kTests, [](const Slice& slice) {
    std::printf("  %llu clocks, %zu requests, %zu reads\n", static_cast<unsigned long long>(slice.env.bench.cycle()),
                slice.env.requests(), slice.env.reads().size());
  });
}
