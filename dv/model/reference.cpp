#include "reference.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace ctc {

void Reference::reset(uint64_t clock) {
  history_.assign(kNumSlots, std::vector<Commit>());
  for (auto& slot : history_) {
    Commit cleared;
    cleared.clock = clock;
    cleared.reset = true;
    slot.push_back(cleared);
  }
}

bool Reference::commit(uint32_t slot, const Descriptor& descriptor, uint64_t clock) {
  auto& commits = history_[slot];
  if (clock < commits.back().clock) return false;
  Commit entry;
  entry.descriptor = descriptor;
  entry.clock = clock;
  commits.push_back(entry);
  return true;
}

const Commit& Reference::in_force(uint32_t slot, uint64_t accepted) const {
  const auto& commits = history_[slot];
  auto later = std::upper_bound(commits.begin(), commits.end(), accepted,
                                [](uint64_t clock, const Commit& commit) { return clock < commit.clock; });
  return later == commits.begin() ? commits.front() : *(later - 1);
}

bool Reference::read_error_in_window(uint64_t first, uint64_t length, uint64_t /*accepted*/,
                                     uint64_t answered) const {
  for (const AxiMemory* memory : memories_) {
    for (const auto& record : memory->error_reads()) {
      bool settled = record.finished != UINT64_MAX && record.finished < error_horizon_;
      if (!settled && record.issued <= answered && record.overlaps(first, length)) return true;
    }
  }
  return false;
}

LaneExpectation Reference::expect(const Descriptor& descriptor, uint32_t x, uint32_t y,
                                  uint64_t accepted, uint64_t answered) const {
  LaneExpectation lane;
  lane.location = locate(descriptor, x, y);
  if (!descriptor.enable) {
    lane.error = LaneError::kSlotDisabled;
    return lane;
  }
  if (descriptor.bad_format()) {
    lane.error = LaneError::kBadFormat;
    return lane;
  }

  const Location& where = lane.location;
  lane.read_error_possible = read_error_in_window(where.tile, kTileBytes, accepted, answered);

  if (!descriptor.compressed) {
    memory_.read(where.sector, kSectorBytes, lane.data);
    return lane;
  }

  uint64_t meta_line = where.meta_byte & ~uint64_t(kBeatBytes - 1);
  if (read_error_in_window(meta_line, kBeatBytes, accepted, answered)) lane.read_error_possible = true;
  lane.code = read_meta_code(memory_, descriptor, where.offset);
  uint8_t payload[kTileBytes];
  size_t length = code_read_bytes(lane.code);
  if (length) memory_.read(where.tile, length, payload);
  uint8_t tile[kTileBytes];
  if (!decode_tile(lane.code, payload, length, descriptor.clear, tile)) {
    lane.error = LaneError::kDecode;
    return lane;
  }
  std::memcpy(lane.data, tile + where.line * 128 + where.half * 64, kSectorBytes);
  return lane;
}

bool Reference::matches(const Quad& quad, const Descriptor& descriptor, uint64_t accepted,
                        uint64_t answered, const QuadResponse& response, std::string* why) const {
  for (int lane = 0; lane < kLanes; lane++) {
    if (!((quad.lane_valid >> lane) & 1)) continue;
    LaneExpectation expected = expect(descriptor, quad.x[lane], quad.y[lane], accepted, answered);
    bool error = (response.lane_error >> lane) & 1;
    char text[320];
    const char* kind = expected.error == LaneError::kSlotDisabled ? "slot disabled"
                       : expected.error == LaneError::kBadFormat  ? "bad format"
                                                                  : "decode error";

    if (error) {
      if (expected.error != LaneError::kNone || expected.read_error_possible) continue;
      std::snprintf(text, sizeof text, "lane %d (%u,%u) sector 0x%010llx: error without cause", lane,
                    quad.x[lane], quad.y[lane], static_cast<unsigned long long>(expected.location.sector));
      if (why) *why = text;
      return false;
    }
    if (expected.error != LaneError::kNone) {
      std::snprintf(text, sizeof text, "lane %d (%u,%u): expected %s, got data", lane, quad.x[lane],
                    quad.y[lane], kind);
      if (why) *why = text;
      return false;
    }
    for (int byte = 0; byte < kSectorBytes; byte++) {
      if (response.data[lane][byte] == expected.data[byte]) continue;
      std::snprintf(text, sizeof text,
                    "lane %d (%u,%u) sector 0x%010llx byte %d: expected 0x%02x, got 0x%02x", lane,
                    quad.x[lane], quad.y[lane], static_cast<unsigned long long>(expected.location.sector),
                    byte, expected.data[byte], response.data[lane][byte]);
      if (why) *why = text;
      return false;
    }
  }
  return true;
}

std::string Reference::describe(const Commit& commit) const {
  const Descriptor& descriptor = commit.descriptor;
  char clear[32] = "";
  if (descriptor.compressed) std::snprintf(clear, sizeof clear, ", compressed, clear 0x%08x", descriptor.clear);
  char text[160];
  std::snprintf(text, sizeof text, "%s at clock %llu (version %u, base 0x%010llx%s%s)",
                commit.reset ? "reset" : "B", static_cast<unsigned long long>(commit.clock), descriptor.version,
                static_cast<unsigned long long>(descriptor.base), clear, descriptor.enable ? "" : ", disabled");
  return text;
}

bool Reference::check(const Quad& quad, uint64_t accepted, uint64_t answered,
                      const QuadResponse& response, std::string* why) const {
  if (response.lane_valid != quad.lane_valid) {
    if (why) {
      *why = "lane_valid " + std::to_string(response.lane_valid) + ", request had " +
             std::to_string(quad.lane_valid);
    }
    return false;
  }

  const Commit& expected = in_force(quad.slot, accepted);
  std::string reason;
  if (matches(quad, expected.descriptor, accepted, answered, response, &reason)) return true;
  if (!why) return false;

  // name the descriptor the design seems to have used, for the report only
  std::string seen = "no descriptor of the slot's history matches";
  for (const Commit& other : history_[quad.slot]) {
    if (&other == &expected) continue;
    if (matches(quad, other.descriptor, accepted, answered, response, nullptr)) {
      seen = "the response matches the descriptor of " + describe(other);
      break;
    }
  }
  *why = "slot " + std::to_string(quad.slot) + " expected the descriptor of " + describe(expected) + ", " + reason +
         "; " + seen;
  return false;
}

}  // namespace ctc
