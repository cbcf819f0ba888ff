#pragma once

#include <cstdint>
#include <array>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "axi_mem.h"
#include "mem_image.h"
#include "page_table.h"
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

enum class LaneError { kNone, kSlotDisabled, kBadFormat, kDecode, kTranslation };

// Why a lane error that no descriptor or decode error explains may still be accepted.
enum class ReadExcuse { kNone, kInFlight, kBeforeFill };

// A lane whose tile can be translated in more than one way, because its context's settings or
// page tables changed while it was in flight, may return any of the outcomes. error is set
// only when every outcome is an error, and data holds the first outcome with data.
struct LaneExpectation {
  LaneError error = LaneError::kNone;
  bool error_possible = false;
  ReadExcuse read_error = ReadExcuse::kNone;
  Location location;
  uint8_t code = kCodeRaw;
  uint8_t data[kSectorBytes] = {};
  std::vector<std::array<uint8_t, kSectorBytes>> other_data;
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
  void attach(const PageTables* tables) { tables_ = tables; }
  // false when the clock precedes the slot's last recorded commit
  bool commit(uint32_t slot, const Descriptor& descriptor, uint64_t clock);
  const Descriptor& current(uint32_t slot) const { return history_[slot].back().descriptor; }
  const std::vector<Commit>& history(uint32_t slot) const { return history_[slot]; }

  // Translation settings of a context as of the B response of their write, which also
  // invalidates the context. An invalidation takes effect at its B response, and issued is
  // the clock its write was started, from which the tables it leaves may have been walked.
  void set_translation(uint32_t context, bool enable, uint64_t table, uint64_t clock, uint64_t issued);
  void invalidate(uint32_t mask, uint64_t clock, uint64_t issued);
  bool translating(uint32_t context, uint64_t clock) const;
  // Every translation of a virtual tile address of a context that a quad accepted and answered
  // in the given clocks may have used: the settings in force at acceptance or later, and the
  // tables as they stood at any clock since the last invalidation before acceptance.
  void translations(uint32_t context, uint64_t tile, uint64_t accepted, uint64_t answered,
                    std::vector<Walk>* out) const;

  // Memory models whose failing reads excuse lane errors.
  void watch(const AxiMemory* memory);

  // The descriptor a quad accepted in a given clock uses: the one left by the last commit
  // whose B response came in that clock or earlier.
  const Commit& in_force(uint32_t slot, uint64_t accepted) const;

  LaneExpectation expect(const Descriptor& descriptor, uint32_t x, uint32_t y, uint64_t accepted,
                         uint64_t answered, int port = 0) const;

  // True when every valid lane matches the quad under the descriptor in force at acceptance.
  // On a mismatch why names that descriptor, the lane and the first differing byte, and any
  // other descriptor of the slot's history that the response matches. Responses must be
  // checked in the order they are taken.
  bool check(const Quad& quad, uint64_t accepted, uint64_t answered, const QuadResponse& response,
             std::string* why, const Commit** used = nullptr, int port = 0);

  // A failing read of [first, first + length) that excuses an error of a lane on the L1 line
  // at line_address of the port, for a quad accepted and answered in the given clocks.
  ReadExcuse read_error_excuse(uint64_t first, uint64_t length, uint64_t line_address, int port,
                               uint64_t accepted, uint64_t answered) const;

  uint64_t errors_in_flight() const { return errors_in_flight_; }
  uint64_t errors_before_fill() const { return errors_before_fill_; }

 private:
  struct FailedRead {
    const AxiMemory* memory = nullptr;
    size_t index = 0;
  };

  bool matches(const Quad& quad, const Descriptor& descriptor, uint64_t accepted, uint64_t answered,
               const QuadResponse& response, int port, std::vector<LaneExpectation>* lanes,
               std::string* why) const;
  std::string describe(const Commit& commit) const;
  void index_failed_reads() const;

  struct Setting {
    uint64_t clock = 0;
    bool enable = false;
    uint64_t table = 0;
  };
  struct Invalidation {
    uint64_t clock = 0;
    uint64_t issued = 0;
  };

  ReadExcuse walk_excuse(const Walk& walk, uint64_t line_address, int port, uint64_t accepted,
                         uint64_t answered) const;

  const MemoryImage& memory_;
  const PageTables* tables_ = nullptr;
  std::vector<std::vector<Commit>> history_;
  std::vector<Setting> settings_[kNumContexts];
  std::vector<Invalidation> invalidations_[kNumContexts];
  uint64_t reset_clock_ = 0;
  std::vector<const AxiMemory*> memories_;

  // failing reads by 256-byte block, kept up to date from the memory models
  mutable std::map<uint64_t, std::vector<FailedRead>> failed_reads_;
  mutable std::vector<size_t> indexed_;
  // clocks of the responses of each port that carried a read error on an L1 line
  std::map<std::pair<int, uint64_t>, std::vector<uint64_t>> error_answers_;
  uint64_t errors_in_flight_ = 0;
  uint64_t errors_before_fill_ = 0;
};

}  // namespace ctc
