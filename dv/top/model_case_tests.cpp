#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "top_tests.h"

namespace top {

namespace {

constexpr uint32_t kFullRate = 256;
constexpr uint32_t kLastSlot = kNumSlots - 1;
constexpr int kRacedPort = 0;

uint32_t next_version(uint32_t version) { return (version + 1) & 0xFF; }

// descriptor left by the last commit whose B came at or before a clock
const Commit& commit_at(const Reference& reference, uint32_t slot, uint64_t clock) {
  const auto& commits = reference.history(slot);
  size_t index = 0;
  for (size_t i = 0; i < commits.size(); i++) {
    if (commits[i].clock <= clock) index = i;
  }
  return commits[index];
}

// The reference also takes a descriptor committed while the quad waited, so every response
// is compared here with the decode under the descriptor current at acceptance alone.
bool exact_descriptor(TopEnv& env, const Pending& pending, const QuadResponse& response, std::string* why) {
  const Commit& current = commit_at(env.reference, pending.quad.slot, pending.accepted);
  for (int lane = 0; lane < kLanes; lane++) {
    if (!((pending.quad.lane_valid >> lane) & 1)) continue;
    LaneExpectation expected =
        env.reference.expect(current.descriptor, pending.quad.x[lane], pending.quad.y[lane], pending.accepted, env.now());
    if (expected.error != LaneError::kNone) continue;
    if ((response.lane_error >> lane) & 1) {
      *why = "lane " + std::to_string(lane) + " answered with an error";
      return false;
    }
    if (std::memcmp(expected.data, response.data[lane], kSectorBytes) == 0) continue;

    std::string used = "no committed descriptor";
    for (const Commit& other : env.reference.history(pending.quad.slot)) {
      LaneExpectation decoded =
          env.reference.expect(other.descriptor, pending.quad.x[lane], pending.quad.y[lane], pending.accepted, env.now());
      if (decoded.error == LaneError::kNone && std::memcmp(decoded.data, response.data[lane], kSectorBytes) == 0) {
        used = "version " + std::to_string(other.descriptor.version) + " base " + hex(other.descriptor.base) +
               " committed at " + std::to_string(other.clock);
      }
    }
    *why = "slot " + std::to_string(pending.quad.slot) + " lane " + std::to_string(lane) + ": expected version " +
           std::to_string(current.descriptor.version) + " base " + hex(current.descriptor.base) + " committed at " +
           std::to_string(current.clock) + ", data matches " + used;
    return false;
  }
  return true;
}

void check_exactly(TopEnv& env) {
  env.extra_check = [&env](int, const Pending& pending, const QuadResponse& response, std::string* why) {
    return exact_descriptor(env, pending, response, why);
  };
}

void steady_ports(TopEnv& env) {
  env.set_backpressure(1.0, 1.0);
  env.axil.max_delay = 0;
  env.axil.b_ready_rate = 1.0;
  env.axil.r_ready_rate = 1.0;
}

// staged words of a descriptor that differ from the committed one, without its version
bool stage(TopEnv& env, uint32_t slot, const Descriptor& descriptor) {
  for (int word = 0; word < kWordVersion; word++) {
    uint32_t value = descriptor_word(descriptor, word);
    if (value == descriptor_word(env.registers.committed(slot), word)) continue;
    if (!env.write_reg(reg::slot(static_cast<int>(slot), word), value)) return false;
  }
  return true;
}

// first clock of the B response of the last VERSION write
class VersionAnswers {
 public:
  explicit VersionAnswers(TopEnv& env) {
    env.on_b = [this](const AxilOp& op, uint64_t clock) {
      if (op.write && op.addr >= reg::kSlotBase && (op.addr & 0x1F) == 4 * kWordVersion) last_ = clock;
    };
  }
  uint64_t last() const { return last_; }

 private:
  uint64_t last_ = 0;
};

struct RaceCount {
  int before = 0;
  int after = 0;
};

// one quad offered at a lead from the VERSION write of a fresh slot with a new base
bool race_commit(TopEnv& env, uint32_t slot, int port, bool cached, int lead, const VersionAnswers& answers,
                 RaceCount* count) {
  Surface first = env.make_surface(slot, 2, 32, 16, slot % kNumContexts);
  Surface second = env.copy_layout(first);
  second.descriptor.version = next_version(first.descriptor.version);
  if (!env.commit(slot, first.descriptor, true)) return false;

  Quad quad = env.bilinear(first, env.below(first.width), env.below(first.height));
  if (cached) {
    env.issue(port, quad);
    if (!env.drain()) return false;
  }
  if (!stage(env, slot, second.descriptor)) return false;

  uint64_t accepted = 0;
  env.on_answer = [&accepted, port](int k, const Pending& pending, const QuadResponse&, uint64_t) {
    if (k == port) accepted = pending.accepted;
  };
  uint32_t address = reg::slot(static_cast<int>(slot), kWordVersion);
  if (lead < 0) {
    env.issue(port, quad);
    env.idle_clocks(-lead);
    env.queue_write(address, second.descriptor.version);
  } else {
    env.queue_write(address, second.descriptor.version);
    env.idle_clocks(lead);
    env.issue(port, quad);
  }
  if (!env.drain()) return false;
  env.on_answer = nullptr;
  if (accepted < answers.last()) {
    count->before++;
  } else {
    count->after++;
  }
  return true;
}

// t[0] picks the bank with the line bit, and the set folds four nibbles of t[16:1]
uint32_t l1_bank(uint64_t tile) { return static_cast<uint32_t>(tile & 1) << 1; }
uint32_t l1_set(uint64_t tile) {
  return static_cast<uint32_t>(((tile >> 1) ^ (tile >> 5) ^ (tile >> 9) ^ (tile >> 13)) & 0xF);
}

// Line 0 of each of these tiles falls in bank 0 and set 0, the first four lines of an L1
// that the sweep reads. A surface is moved until it has enough of them.
struct Tile {
  uint32_t x = 0;
  uint32_t y = 0;
};

std::vector<Tile> first_set_tiles(const Surface& surface) {
  std::vector<Tile> tiles;
  for (uint32_t y = 0; y < surface.height / 8; y++) {
    for (uint32_t x = 0; x < surface.width / 8; x++) {
      uint64_t tile = (surface.descriptor.base + tile_offset(surface.descriptor, x, y)) >> 8;
      if (l1_bank(tile) == 0 && l1_set(tile) == 0) tiles.push_back({x, y});
    }
  }
  return tiles;
}

Surface surface_with_first_set(TopEnv& env, uint32_t slot, size_t count, std::vector<Tile>* tiles) {
  Surface surface = env.make_surface(slot, 2, 128, 128, 1);
  for (*tiles = first_set_tiles(surface); tiles->size() < count; *tiles = first_set_tiles(surface)) {
    surface = env.copy_layout(surface);
  }
  tiles->resize(count);
  return surface;
}

// four lanes in one sector of line 0 of a tile
Quad sector_quad(const Surface& surface, uint32_t tile_x, uint32_t tile_y) {
  Quad quad;
  quad.slot = surface.slot;
  quad.lane_valid = 0xF;
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = static_cast<uint16_t>(tile_x * 8 + (lane & 1));
    quad.y[lane] = static_cast<uint16_t>(tile_y * 8 + (lane >> 1));
  }
  return quad;
}

// The walk is placed from a held write of a slot in its middle, which is answered a fixed
// time after the walk releases it, because the walk takes one slot per clock at full rate.
// The return to the old version comes after the next walk and the sweep of the first L1. It
// is held only if the walk read the raced slot before the scrubber took the raced version.
constexpr uint32_t kAnchorSlot = 512;
constexpr uint64_t kPassClocks = 3080;
constexpr int kOffsetStart = -8;
constexpr int kTrialLimit = 8;
constexpr uint64_t kSweptL1 = 400;
constexpr int kStreamLead = 8;
constexpr size_t kRacedLines = 4;

enum class Walk { kFailed, kTakenBefore, kTakenAfter };

// quads of the returned version on the raced lines, from their own L1 and another
bool read_returned(TopEnv& env, const std::vector<Quad>& quads) {
  for (const Quad& quad : quads) {
    env.issue(kRacedPort, quad);
    env.issue(kRacedPort + 1, quad);
  }
  return env.drain();
}

// the return write of a trial that finds it held is left for the caller
struct WalkTrial {
  Walk walk = Walk::kFailed;
  std::vector<Quad> quads;
  uint64_t raced_b = 0;
};

WalkTrial walk_trial(TopEnv& env, int offset, const VersionAnswers& answers, std::string* why) {
  WalkTrial trial;
  if (!env.start()) return trial;
  steady_ports(env);
  check_exactly(env);
  if (!env.write_reg(reg::kScrubRate, kFullRate)) return trial;

  // anchor slot committed twice, so its return to the first version is held until a walk
  Surface anchor = env.make_surface(kAnchorSlot, 2, 32, 8, 2);
  anchor.descriptor.version = 1;
  if (!env.commit(anchor.slot, anchor.descriptor, true)) return trial;
  anchor.descriptor.version = 2;
  uint64_t queued = env.now();
  if (!env.commit(anchor.slot, anchor.descriptor)) return trial;
  uint64_t latency = answers.last() - queued;

  // raced slot, its descriptor cached on the raced port by a quad outside the first set
  std::vector<Tile> tiles;
  Surface raced = surface_with_first_set(env, kLastSlot, kRacedLines, &tiles);
  raced.descriptor.version = 5;
  if (!env.commit(raced.slot, raced.descriptor, true)) return trial;
  Tile warm = {tiles[0].x ^ 1, tiles[0].y};
  env.issue(kRacedPort, sector_quad(raced, warm.x, warm.y));
  if (!env.drain()) return trial;
  for (const Tile& tile : tiles) trial.quads.push_back(sector_quad(raced, tile.x, tile.y));

  anchor.descriptor.version = 1;
  queued = env.now();
  if (!env.commit(anchor.slot, anchor.descriptor)) return trial;
  uint64_t anchored = answers.last();
  if (anchored - queued <= kUnheldLimit) {
    *why = "the anchor write was not held";
    return trial;
  }

  // raced commit of version 6, with quads of version 5 on the first set just before its B
  uint64_t target = anchored + (kLastSlot - kAnchorSlot) + offset;
  uint64_t ahead = std::max<uint64_t>(latency, kStreamLead);
  if (env.now() + ahead > target) {
    *why = "the walk of the last slot came too soon after the anchor";
    return trial;
  }
  env.idle_clocks(static_cast<int>(target - ahead - env.now()));
  uint32_t address = reg::slot(static_cast<int>(kLastSlot), kWordVersion);
  for (uint64_t clock = env.now(); clock < target && env.ok(); clock = env.now()) {
    if (clock + latency == target) env.queue_write(address, 6);
    uint64_t line = clock + kStreamLead - target;
    if (clock + kStreamLead >= target && line < trial.quads.size()) env.issue(kRacedPort, trial.quads[line]);
    env.step();
  }
  if (!env.run([&] { return answers.last() > anchored; }, 200, "raced commit")) return trial;
  trial.raced_b = answers.last();

  // return to version 5 with a new base, after the next walk and the sweep of the first L1
  Surface returned = env.copy_layout(raced);
  returned.descriptor.version = 5;
  if (!stage(env, kLastSlot, returned.descriptor)) return trial;
  env.idle_clocks(static_cast<int>(trial.raced_b + kPassClocks + kSweptL1 - env.now()));
  queued = env.now();
  env.queue_write(address, 5);
  while (env.ok() && answers.last() <= trial.raced_b && env.now() - queued <= kUnheldLimit) env.step();
  if (!env.ok()) return trial;
  std::printf("offset %d: raced B %llu clocks after the anchor, return %s\n", offset,
              static_cast<unsigned long long>(trial.raced_b - anchored),
              answers.last() > trial.raced_b ? "not held" : "held");
  if (answers.last() <= trial.raced_b) {
    trial.walk = Walk::kTakenAfter;
    return trial;
  }
  if (!read_returned(env, trial.quads)) return trial;
  trial.walk = Walk::kTakenBefore;
  return trial;
}

}  // namespace

// a quad accepted around a commit of its slot, with its descriptor missing or cached
bool test_commit_refill(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  steady_ports(env);
  env.set_memory(30, 60, 1.0, 1.0);
  check_exactly(env);
  VersionAnswers answers(env);

  RaceCount missing;
  RaceCount cached;
  uint32_t slot = 600;
  for (int mode = 0; mode < 2; mode++) {
    for (int lead = -4; lead <= 16; lead++) {
      int port = static_cast<int>(slot % kPorts);
      if (!race_commit(env, slot, port, mode == 1, lead, answers, mode == 1 ? &cached : &missing)) {
        return settle(env, why);
      }
      slot++;
    }
  }
  std::printf("descriptor missing: %d quads accepted before B, %d after\n", missing.before, missing.after);
  std::printf("descriptor cached: %d quads accepted before B, %d after\n", cached.before, cached.after);
  expect(missing.before >= 4 && missing.after >= 4 && cached.before >= 4 && cached.after >= 4,
         "too few quads on one side of B", why);
  return settle(env, why) && why->empty();
}

// A commit of the slot that the walk visits last, while quads accepted before its B
// allocate lines of the old version in the first clocks of the sweep. Every resident line
// must stay inside the scrubber's interval, which its checker asserts at every sweep, and the
// return to the old version must never meet those lines. The offset rises from below the
// walk until the scrubber takes the raced version after the walk, and falls by three first
// if it already does.
bool test_commit_walk(TopEnv& env, const Options&, std::string* why) {
  int offset = kOffsetStart;
  int before = 0;
  int trials = 0;
  VersionAnswers answers(env);
  WalkTrial trial;
  while (trials < kTrialLimit) {
    trial = walk_trial(env, offset, answers, why);
    trials++;
    if (trial.walk == Walk::kFailed) return settle(env, why) && why->empty();
    if (trial.walk == Walk::kTakenAfter && before > 0) break;
    if (trial.walk == Walk::kTakenAfter) {
      offset -= 3;
    } else {
      before++;
      offset++;
    }
  }
  std::printf("%d trials, %d with the raced version taken before the walk, last offset %d\n", trials, before, offset);
  if (!expect(trial.walk == Walk::kTakenAfter && before >= 2, "the raced commit was not placed on both sides of the walk", why)) {
    return false;
  }

  // the last return write is followed to its B
  if (!env.run([&] { return !env.axil.write_busy; }, 2 * kHoldBound, "return to version 5")) return settle(env, why);
  if (!read_returned(env, trial.quads)) return settle(env, why);
  return settle(env, why) && why->empty();
}

}  // namespace top
