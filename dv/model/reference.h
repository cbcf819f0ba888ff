#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "mem_image.h"
#include "surface.h"

namespace ctc {

constexpr int kLanes = 4;

struct Quad {
  uint32_t slot = 0;
  uint8_t lane_valid = 0;
  uint16_t x[kLanes] = {};
  uint16_t y[kLanes] = {};
};

struct QuadResponse {
  uint8_t lane_valid = 0;
  uint8_t lane_error = 0;
  uint8_t data[kLanes][kSectorBytes] = {};
};

enum class LaneError { kNone, kSlotDisabled, kBadFormat, kDecode };

struct LaneExpectation {
  LaneError error = LaneError::kNone;
  bool read_error_possible = false;
  Location location;
  uint8_t code = kCodeRaw;
  uint8_t data[kSectorBytes] = {};
};

struct Commit {
  Descriptor descriptor;
  uint64_t clock = 0;
  bool reset = false;
};

// Transaction-level model of the texture path: the descriptor history of every slot and
// the decode of the memory image under a descriptor.
class Reference {
 public:
  explicit Reference(const MemoryImage& memory) : memory_(memory) { reset(0); }

  void reset(uint64_t clock);
  // false when the clock precedes the slot's last recorded commit
  bool commit(uint32_t slot, const Descriptor& descriptor, uint64_t clock);
  const Descriptor& current(uint32_t slot) const { return history_[slot].back().descriptor; }
  const std::vector<Commit>& history(uint32_t slot) const { return history_[slot]; }

  // Memory models whose erroring reads excuse lane errors.
  void watch(const AxiMemory* memory) { memories_.push_back(memory); }

  // An erroring read excuses errors of lanes answered after its issue, and of lanes accepted
  // after its last beat while its error fill may still be on the way to an L1. Once every
  // quad has been answered no such fill is left, so reads finished before that clock
  // excuse nothing more.
  void settle_errors(uint64_t clock) { error_horizon_ = clock; }

  // The descriptor a quad accepted in a given clock uses: the one left by the last commit
  // whose B response came in that clock or earlier.
  const Commit& in_force(uint32_t slot, uint64_t accepted) const;

  LaneExpectation expect(const Descriptor& descriptor, uint32_t x, uint32_t y, uint64_t accepted,
                         uint64_t answered) const;

  // True when every valid lane matches the quad under the descriptor in force at acceptance.
  // On a mismatch why names that descriptor, the lane and the first differing byte, and any
  // other descriptor of the slot's history that the response matches.
  bool check(const Quad& quad, uint64_t accepted, uint64_t answered, const QuadResponse& response,
             std::string* why) const;

  bool read_error_in_window(uint64_t first, uint64_t length, uint64_t accepted, uint64_t answered) const;

 private:
  bool matches(const Quad& quad, const Descriptor& descriptor, uint64_t accepted, uint64_t answered,
               const QuadResponse& response, std::string* why) const;
  std::string describe(const Commit& commit) const;

  const MemoryImage& memory_;
  std::vector<std::vector<Commit>> history_;
  std::vector<const AxiMemory*> memories_;
  uint64_t error_horizon_ = 0;
};

}  // namespace ctc
