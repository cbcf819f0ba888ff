#include <algorithm>
#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "top_tests.h"

namespace top {

namespace {

constexpr uint32_t kFullRate = 256;
constexpr uint32_t kSlowRate = 1;
constexpr uint32_t kLastSlot = kNumSlots - 1;
constexpr uint32_t kAnchorSlot = kNumSlots - 2;
constexpr uint32_t kFillerSlot = 900;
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

// first clock of the B response of every VERSION write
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

// The quad whose descriptor is missing or whose descriptor cache entry is about to be
// replaced, placed around the version write of its slot.
struct RaceCount {
  int before = 0;
  int after = 0;
};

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
  uint64_t accepted = 0;
  env.on_answer = [&accepted, port](int k, const Pending& pending, const QuadResponse&, uint64_t) {
    if (k == port) accepted = pending.accepted;
  };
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

// a tile of the surface whose line 0 falls in bank 0 and set 0
bool first_line_tile(const Surface& surface, uint32_t* tile_x, uint32_t* tile_y) {
  for (uint32_t y = 0; y < surface.height / 8; y++) {
    for (uint32_t x = 0; x < surface.width / 8; x++) {
      uint64_t tile = (surface.descriptor.base + tile_offset(surface.descriptor, x, y)) >> 8;
      if (l1_bank(tile) == 0 && l1_set(tile) == 0) {
        *tile_x = x;
        *tile_y = y;
        return true;
      }
    }
  }
  return false;
}

Surface surface_with_first_line(TopEnv& env, uint32_t slot, uint32_t context, uint32_t* tile_x, uint32_t* tile_y) {
  Surface surface = env.make_surface(slot, 2, 64, 64, context);
  while (!first_line_tile(surface, tile_x, tile_y)) surface = env.copy_layout(surface);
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


// The B of a held write comes a fixed time after the walk that releases it, and a pass at
// full rate with no lookup waiting takes a fixed time, so the next walk of the last slot is
// placed from the held write of the slot walked just before it. The offsets move the B of
// the raced commit over that walk, and the leads move the quads of the old version over B.
constexpr uint64_t kPassClocks = 3080;
constexpr int kWalkOffsetFirst = -4;
constexpr int kWalkOffsetLast = 14;
constexpr int kStreamLeads[] = {10};
constexpr int kStreamQuads = 4;

bool walk_trial(TopEnv& env, int offset, int lead, std::string* why) {
  if (!env.start()) return false;
  steady_ports(env);
  check_exactly(env);
  VersionAnswers answers(env);
  if (!env.write_reg(reg::kScrubRate, kFullRate)) return false;

  // a line of another slot in way 0 of the raced set, so the raced line takes way 1
  uint32_t filler_x = 0;
  uint32_t filler_y = 0;
  Surface filler = surface_with_first_line(env, kFillerSlot, 3, &filler_x, &filler_y);
  if (!env.commit(filler.slot, filler.descriptor, true)) return false;
  env.issue(kRacedPort, sector_quad(filler, filler_x, filler_y));

  uint32_t tile_x = 0;
  uint32_t tile_y = 0;
  Surface raced = surface_with_first_line(env, kLastSlot, 1, &tile_x, &tile_y);
  raced.descriptor.version = 5;
  if (!env.commit(raced.slot, raced.descriptor, true)) return false;
  if (!env.drain()) return false;

  // anchor: a write of the slot walked just before the raced one, held until a walk
  Surface anchor = env.make_surface(kAnchorSlot, 2, 32, 8, 2);
  anchor.descriptor.version = 1;
  if (!env.commit(anchor.slot, anchor.descriptor, true)) return false;
  anchor.descriptor.version = 2;
  uint64_t queued = env.now();
  if (!env.commit(anchor.slot, anchor.descriptor)) return false;
  uint64_t latency = answers.last() - queued;
  anchor.descriptor.version = 1;
  queued = env.now();
  if (!env.commit(anchor.slot, anchor.descriptor)) return false;
  uint64_t anchored = answers.last();
  if (anchored - queued <= kUnheldLimit) {
    *why = "the anchor write was not held";
    return false;
  }

  // raced commit of version 6, with quads of version 5 on the raced line around its B
  uint64_t target = anchored + kPassClocks + offset;
  uint64_t ahead = std::max<uint64_t>(latency, lead);
  if (!env.run([&] { return env.now() + ahead >= target; }, 2 * kPassClocks, "raced commit")) return false;
  uint32_t address = reg::slot(static_cast<int>(kLastSlot), kWordVersion);
  Quad quad = sector_quad(raced, tile_x, tile_y);
  for (uint64_t clock = env.now(); clock < target + kStreamQuads && env.ok(); clock = env.now()) {
    if (clock + latency == target) env.queue_write(address, 6);
    if (clock + lead >= target && clock + lead < target + kStreamQuads) env.issue(kRacedPort, quad);
    env.step();
  }
  if (!env.run([&] { return answers.last() > anchored; }, 200, "raced commit")) return false;
  uint64_t raced_b = answers.last();

  // return to version 5 with a new base, held in the correct design until the old line is gone
  Surface returned = env.copy_layout(raced);
  returned.descriptor.version = 5;
  if (!env.write_reg(reg::kScrubRate, kSlowRate)) return false;
  if (!stage(env, kLastSlot, returned.descriptor)) return false;
  queued = env.now();
  env.queue_write(address, 5);
  if (!env.run([&] { return answers.last() > raced_b; }, 4 * kHoldBound, "return to version 5")) return false;
  uint64_t returned_b = answers.last();
  env.issue(kRacedPort, quad);
  env.issue(kRacedPort + 1, quad);
  if (!env.drain()) return false;
  if (!env.write_reg(reg::kScrubRate, kFullRate)) return false;
  std::printf("offset %d lead %d: unheld write %llu clocks, raced B %lld from the predicted walk, return held %llu clocks\n",
              offset, lead, static_cast<unsigned long long>(latency),
              static_cast<long long>(raced_b) - static_cast<long long>(anchored + kPassClocks),
              static_cast<unsigned long long>(returned_b - queued));
  return true;
}

}  // namespace

// a quad accepted around a commit of its slot, with its descriptor missing or cached
bool test_commit_refill(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  steady_ports(env);
  check_exactly(env);
  VersionAnswers answers(env);

  RaceCount missing;
  RaceCount cached;
  uint32_t slot = 600;
  for (int mode = 0; mode < 2; mode++) {
    for (int lead = -8; lead <= 16; lead++) {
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

// A commit of the slot that the walk visits last, while a quad accepted before its B
// allocates a line of the old version in the first clocks of the sweep. The write that
// returns to the old version must then be held until that line is swept, so quads of the
// returned version never see the old line.
bool test_commit_walk(TopEnv& env, const Options&, std::string* why) {
  int trials = 0;
  for (int offset = kWalkOffsetFirst; offset <= kWalkOffsetLast && why->empty(); offset += 2) {
    for (int lead : kStreamLeads) {
      if (!walk_trial(env, offset, lead, why)) return settle(env, why) && why->empty();
      trials++;
    }
  }
  std::printf("%d trials\n", trials);
  return settle(env, why) && why->empty();
}

}  // namespace top
