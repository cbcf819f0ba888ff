#pragma once

#include <cstdint>
#include <map>
#include <utility>
#include <vector>

#include "mem_image.h"

namespace ctc {

constexpr uint64_t kXlatePageBytes = uint64_t(1) << 16;
constexpr uint64_t kXlatePageMask = ~(kXlatePageBytes - 1) & kAddressMask;
constexpr int kTableEntries = 4096;
constexpr uint64_t kTableBytes = 8 * kTableEntries;
constexpr uint64_t kEntryValid = 1;
constexpr uint64_t kTableBaseMask = kAddressMask & ~uint64_t(0xFFF);

inline uint64_t level1_entry_address(uint64_t table, uint64_t address) {
  return (table & kTableBaseMask) + 8 * ((address >> 28) & 0xFFF);
}
inline uint64_t level2_entry_address(uint64_t table, uint64_t address) {
  return (table & kTableBaseMask) + 8 * ((address >> 16) & 0xFFF);
}
inline uint64_t table_entry(uint64_t table) { return (table & kTableBaseMask) | kEntryValid; }
inline uint64_t page_entry(uint64_t page) { return (page & kXlatePageMask) | kEntryValid; }
// the 32-byte beat a walk reads for an entry
inline uint64_t walk_beat(uint64_t entry_address) { return entry_address & ~uint64_t(31); }

enum class WalkResult { kOff, kMapped, kLevel1Fault, kLevel2Fault };

// fault kinds of XLATE_FAULT
enum FaultKind { kFaultLevel1 = 0, kFaultLevel2 = 1, kFaultWalkRead = 2 };

struct Walk {
  WalkResult result = WalkResult::kOff;
  uint64_t address = 0;
  uint64_t level1_entry = 0;
  uint64_t level2_entry = 0;  // zero when the walk ends at level 1

  bool fault() const { return result == WalkResult::kLevel1Fault || result == WalkResult::kLevel2Fault; }
  bool operator<(const Walk& other) const {
    return std::make_pair(int(result), address) < std::make_pair(int(other.result), other.address);
  }
};

// Page table entries in a memory image, with the clock of every change, so that a walk can be
// repeated as it would have read the tables at an earlier clock. Tables are written only
// through this class; entries never written read from the image as they stand.
class PageTables {
 public:
  explicit PageTables(MemoryImage& memory) : memory_(memory) {}

  // a table of 4096 invalid entries
  void clear_table(uint64_t table, uint64_t clock);
  void write_entry(uint64_t address, uint64_t value, uint64_t clock);
  uint64_t entry(uint64_t address, uint64_t clock) const;
  // clocks in (after, until] at which the entry changed
  void changes(uint64_t address, uint64_t after, uint64_t until, std::vector<uint64_t>* clocks) const;

  // the walk of a context with translation on, reading the tables as they stood at a clock
  Walk walk(uint64_t table, uint64_t address, uint64_t clock) const;
  // every walk that tables read at some clock in [first, last] could give
  void walks(uint64_t table, uint64_t address, uint64_t first, uint64_t last, std::vector<Walk>* out) const;

  // an entry pointing at a level-2 table or a page, written as a valid entry
  void map_table(uint64_t table, uint64_t address, uint64_t level2, uint64_t clock) {
    write_entry(level1_entry_address(table, address), table_entry(level2), clock);
  }
  void map_page(uint64_t level2, uint64_t address, uint64_t page, uint64_t clock) {
    write_entry(level2_entry_address(level2, address), page_entry(page), clock);
  }

 private:
  uint64_t current(uint64_t address) const;

  MemoryImage& memory_;
  std::map<uint64_t, std::vector<std::pair<uint64_t, uint64_t>>> history_;
};

}  // namespace ctc
