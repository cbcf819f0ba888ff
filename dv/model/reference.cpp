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
  for (int c = 0; c < kNumContexts; c++) {
    settings_[c].assign(1, Setting());
    settings_[c].front().clock = clock;
    invalidations_[c].clear();
  }
  reset_clock_ = clock;
  failed_reads_.clear();
  indexed_.assign(memories_.size(), 0);
  error_answers_.clear();
  errors_in_flight_ = 0;
  errors_before_fill_ = 0;
}

void Reference::watch(const AxiMemory* memory) {
  memories_.push_back(memory);
  indexed_.push_back(0);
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

void Reference::set_translation(uint32_t context, bool enable, uint64_t table, uint64_t clock, uint64_t issued) {
  Setting setting;
  setting.clock = clock;
  setting.enable = enable;
  setting.table = table & kTableBaseMask;
  settings_[context].push_back(setting);
  invalidate(1u << context, clock, issued);
}

void Reference::invalidate(uint32_t mask, uint64_t clock, uint64_t issued) {
  for (int c = 0; c < kNumContexts; c++) {
    if ((mask >> c) & 1) invalidations_[c].push_back({clock, issued});
  }
}

bool Reference::translating(uint32_t context, uint64_t clock) const {
  bool enable = false;
  for (const Setting& setting : settings_[context]) {
    if (setting.clock <= clock) enable = setting.enable;
  }
  return enable;
}

void Reference::translations(uint32_t context, uint64_t tile, uint64_t accepted, uint64_t answered,
                             std::vector<Walk>* out) const {
  out->clear();
  const auto& settings = settings_[context];
  size_t first = 0;
  while (first + 1 < settings.size() && settings[first + 1].clock <= accepted) first++;

  // a micro-TLB may hold any entry walked since the last invalidation that ended before acceptance
  uint64_t walked_from = reset_clock_;
  for (const Invalidation& invalidation : invalidations_[context]) {
    if (invalidation.clock <= accepted) walked_from = std::max(walked_from, invalidation.issued);
  }

  for (size_t i = first; i < settings.size() && (i == first || settings[i].clock <= answered); i++) {
    if (!settings[i].enable || !tables_) {
      Walk off;
      off.address = tile;
      out->push_back(off);
      continue;
    }
    tables_->walks(settings[i].table, tile, walked_from, answered, out);
  }
  std::sort(out->begin(), out->end());
  out->erase(std::unique(out->begin(), out->end(),
                         [](const Walk& a, const Walk& b) { return !(a < b) && !(b < a); }),
             out->end());
}

const Commit& Reference::in_force(uint32_t slot, uint64_t accepted) const {
  const auto& commits = history_[slot];
  auto later = std::upper_bound(commits.begin(), commits.end(), accepted,
                                [](uint64_t clock, const Commit& commit) { return clock < commit.clock; });
  return later == commits.begin() ? commits.front() : *(later - 1);
}

void Reference::index_failed_reads() const {
  for (size_t m = 0; m < memories_.size(); m++) {
    const auto& reads = memories_[m]->error_reads();

    // a memory reset drops its records
    if (reads.size() < indexed_[m]) {
      for (auto& entry : failed_reads_) {
        auto& list = entry.second;
        list.erase(std::remove_if(list.begin(), list.end(),
                                  [&](const FailedRead& read) { return read.memory == memories_[m]; }),
                   list.end());
      }
      indexed_[m] = 0;
    }

    for (size_t k = indexed_[m]; k < reads.size(); k++) {
      uint64_t last = reads[k].addr + uint64_t(reads[k].beats) * kBeatBytes - 1;
      for (uint64_t block = reads[k].addr >> 8; block <= last >> 8; block++) {
        failed_reads_[block].push_back({memories_[m], k});
      }
    }
    indexed_[m] = reads.size();
  }
}

ReadExcuse Reference::read_error_excuse(uint64_t first, uint64_t length, uint64_t line_address, int port,
                                        uint64_t accepted, uint64_t answered) const {
  index_failed_reads();
  ReadExcuse excuse = ReadExcuse::kNone;
  for (uint64_t block = first >> 8; block <= (first + length - 1) >> 8; block++) {
    auto found = failed_reads_.find(block);
    if (found == failed_reads_.end()) continue;
    for (const FailedRead& failed : found->second) {
      const AxiReadRecord& read = failed.memory->error_reads()[failed.index];
      if (!read.overlaps(first, length) || read.issued > answered) continue;
      if (read.finished == UINT64_MAX || read.finished >= accepted) return ReadExcuse::kInFlight;

      // The L1 learns of the error only when it takes the error fill, which is not visible
      // here but comes before the first response of the port that carries it.
      uint64_t fill_bound = answered;
      auto answers = error_answers_.find({port, line_address});
      if (answers != error_answers_.end()) {
        auto later = std::upper_bound(answers->second.begin(), answers->second.end(), read.finished);
        if (later != answers->second.end()) fill_bound = std::min(fill_bound, *later);
      }
      if (accepted <= fill_bound) excuse = ReadExcuse::kBeforeFill;
    }
  }
  return excuse;
}

namespace {

ReadExcuse stronger(ReadExcuse a, ReadExcuse b) {
  if (a == ReadExcuse::kInFlight || b == ReadExcuse::kInFlight) return ReadExcuse::kInFlight;
  if (a == ReadExcuse::kBeforeFill || b == ReadExcuse::kBeforeFill) return ReadExcuse::kBeforeFill;
  return ReadExcuse::kNone;
}

}  // namespace

ReadExcuse Reference::walk_excuse(const Walk& walk, uint64_t line_address, int port, uint64_t accepted,
                                  uint64_t answered) const {
  if (walk.result == WalkResult::kOff) return ReadExcuse::kNone;
  ReadExcuse excuse =
      read_error_excuse(walk_beat(walk.level1_entry), kBeatBytes, line_address, port, accepted, answered);
  if (walk.result != WalkResult::kLevel1Fault) {
    excuse = stronger(excuse, read_error_excuse(walk_beat(walk.level2_entry), kBeatBytes, line_address, port,
                                                accepted, answered));
  }
  return excuse;
}

LaneExpectation Reference::expect(const Descriptor& descriptor, uint32_t x, uint32_t y,
                                  uint64_t accepted, uint64_t answered, int port) const {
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
  uint64_t line_address = where.tile + where.line * 128;
  uint64_t sector_in_tile = where.sector - where.tile;
  uint64_t meta_line = where.meta_byte & ~uint64_t(kBeatBytes - 1);
  if (descriptor.compressed) lane.code = read_meta_code(memory_, descriptor, where.offset);

  std::vector<Walk> walks;
  translations(descriptor.context, where.tile, accepted, answered, &walks);
  bool have_data = false;
  LaneError first_error = LaneError::kNone;
  for (const Walk& walk : walks) {
    lane.read_error = stronger(lane.read_error, walk_excuse(walk, line_address, port, accepted, answered));
    if (walk.fault()) {
      if (first_error == LaneError::kNone) first_error = LaneError::kTranslation;
      continue;
    }

    uint64_t tile_address = walk.address;
    lane.read_error =
        stronger(lane.read_error, read_error_excuse(tile_address, kTileBytes, line_address, port, accepted, answered));
    std::array<uint8_t, kSectorBytes> data;
    if (!descriptor.compressed) {
      memory_.read(tile_address + sector_in_tile, kSectorBytes, data.data());
    } else {
      if (lane.read_error != ReadExcuse::kInFlight) {
        lane.read_error = stronger(lane.read_error,
                                   read_error_excuse(meta_line, kBeatBytes, line_address, port, accepted, answered));
      }
      uint8_t payload[kTileBytes];
      size_t length = code_read_bytes(lane.code);
      if (length) memory_.read(tile_address, length, payload);
      uint8_t tile[kTileBytes];
      if (!decode_tile(lane.code, payload, length, descriptor.clear, tile)) {
        if (first_error == LaneError::kNone) first_error = LaneError::kDecode;
        continue;
      }
      std::memcpy(data.data(), tile + sector_in_tile, kSectorBytes);
    }
    if (!have_data) {
      std::memcpy(lane.data, data.data(), kSectorBytes);
      have_data = true;
    } else if (std::memcmp(lane.data, data.data(), kSectorBytes) != 0) {
      lane.other_data.push_back(data);
    }
  }
  lane.error_possible = first_error != LaneError::kNone;
  if (!have_data) lane.error = first_error;
  return lane;
}

bool Reference::matches(const Quad& quad, const Descriptor& descriptor, uint64_t accepted,
                        uint64_t answered, const QuadResponse& response, int port,
                        std::vector<LaneExpectation>* lanes, std::string* why) const {
  lanes->assign(kLanes, LaneExpectation());
  for (int lane = 0; lane < kLanes; lane++) {
    if (!((quad.lane_valid >> lane) & 1)) continue;
    LaneExpectation& expected = (*lanes)[lane];
    expected = expect(descriptor, quad.x[lane], quad.y[lane], accepted, answered, port);
    bool error = (response.lane_error >> lane) & 1;
    char text[320];
    const char* kind = expected.error == LaneError::kSlotDisabled ? "slot disabled"
                       : expected.error == LaneError::kBadFormat  ? "bad format"
                       : expected.error == LaneError::kDecode     ? "decode error"
                                                                  : "translation fault";

    if (error) {
      if (expected.error != LaneError::kNone || expected.error_possible ||
          expected.read_error != ReadExcuse::kNone) {
        continue;
      }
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
    bool other = false;
    for (const auto& data : expected.other_data) other |= std::memcmp(response.data[lane], data.data(), kSectorBytes) == 0;
    if (other) continue;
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

bool Reference::check(const Quad& quad, uint64_t accepted, uint64_t answered, const QuadResponse& response,
                      std::string* why, const Commit** used, int port) {
  if (response.lane_valid != quad.lane_valid) {
    if (why) {
      *why = "lane_valid " + std::to_string(response.lane_valid) + ", request had " +
             std::to_string(quad.lane_valid);
    }
    return false;
  }
  uint8_t invalid_errors = response.lane_error & ~quad.lane_valid & ((1u << kLanes) - 1);
  if (invalid_errors) {
    if (why) *why = "lane_error " + std::to_string(response.lane_error) + " set on an invalid lane";
    return false;
  }

  const Commit& expected = in_force(quad.slot, accepted);
  if (used) *used = &expected;
  std::string reason;
  std::vector<LaneExpectation> lanes;
  if (matches(quad, expected.descriptor, accepted, answered, response, port, &lanes, &reason)) {
    // lanes failed by a read bound later errors of their port and line
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((response.lane_error >> lane) & 1) || lanes[lane].error != LaneError::kNone) continue;
      const Location& where = lanes[lane].location;
      error_answers_[{port, where.tile + where.line * 128}].push_back(answered);
      if (lanes[lane].read_error == ReadExcuse::kInFlight) errors_in_flight_++;
      if (lanes[lane].read_error == ReadExcuse::kBeforeFill) errors_before_fill_++;
    }
    return true;
  }
  if (!why) return false;

  // name the descriptor the design seems to have used, for the report only
  std::string seen = "no descriptor of the slot's history matches";
  for (const Commit& other : history_[quad.slot]) {
    if (&other == &expected) continue;
    std::vector<LaneExpectation> other_lanes;
    if (matches(quad, other.descriptor, accepted, answered, response, port, &other_lanes, nullptr)) {
      seen = "the response matches the descriptor of " + describe(other);
      break;
    }
  }
  *why = "slot " + std::to_string(quad.slot) + " expected the descriptor of " + describe(expected) + ", " + reason +
         "; " + seen;
  return false;
}

}  // namespace ctc
