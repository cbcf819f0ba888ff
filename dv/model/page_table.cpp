#include "page_table.h"

#include <algorithm>

namespace ctc {

uint64_t PageTables::current(uint64_t address) const {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value |= uint64_t(memory_.read_byte(address + i)) << (8 * i);
  return value;
}

void PageTables::clear_table(uint64_t table, uint64_t clock) {
  for (int i = 0; i < kTableEntries; i++) write_entry((table & kTableBaseMask) + 8 * i, 0, clock);
}

void PageTables::write_entry(uint64_t address, uint64_t value, uint64_t clock) {
  address &= kAddressMask & ~uint64_t(7);
  auto& changes = history_[address];
  if (changes.empty()) changes.push_back({0, current(address)});
  if (clock < changes.back().first) clock = changes.back().first;
  changes.push_back({clock, value});
  for (int i = 0; i < 8; i++) memory_.write_byte(address + i, static_cast<uint8_t>(value >> (8 * i)));
}

uint64_t PageTables::entry(uint64_t address, uint64_t clock) const {
  address &= kAddressMask & ~uint64_t(7);
  auto found = history_.find(address);
  if (found == history_.end()) return current(address);
  const auto& changes = found->second;
  auto later = std::upper_bound(changes.begin(), changes.end(), clock,
                                [](uint64_t when, const std::pair<uint64_t, uint64_t>& change) { return when < change.first; });
  return later == changes.begin() ? changes.front().second : (later - 1)->second;
}

void PageTables::changes(uint64_t address, uint64_t after, uint64_t until, std::vector<uint64_t>* clocks) const {
  auto found = history_.find(address & kAddressMask & ~uint64_t(7));
  if (found == history_.end()) return;
  for (const auto& change : found->second) {
    if (change.first > after && change.first <= until) clocks->push_back(change.first);
  }
}

Walk PageTables::walk(uint64_t table, uint64_t address, uint64_t clock) const {
  Walk result;
  result.level1_entry = level1_entry_address(table, address);
  uint64_t level1 = entry(result.level1_entry, clock);
  if (!(level1 & kEntryValid)) {
    result.result = WalkResult::kLevel1Fault;
    return result;
  }
  result.level2_entry = level2_entry_address(level1, address);
  uint64_t level2 = entry(result.level2_entry, clock);
  if (!(level2 & kEntryValid)) {
    result.result = WalkResult::kLevel2Fault;
    return result;
  }
  result.result = WalkResult::kMapped;
  result.address = (level2 & kXlatePageMask) | (address & (kXlatePageBytes - 1));
  return result;
}

void PageTables::walks(uint64_t table, uint64_t address, uint64_t first, uint64_t last, std::vector<Walk>* out) const {
  std::vector<uint64_t> level1_clocks = {first};
  changes(level1_entry_address(table, address), first, last, &level1_clocks);
  for (uint64_t level1_clock : level1_clocks) {
    Walk outer = walk(table, address, level1_clock);
    if (outer.result == WalkResult::kLevel1Fault) {
      out->push_back(outer);
      continue;
    }

    // the level-2 entry may be read later than the level-1 entry, up to the last clock
    std::vector<uint64_t> level2_clocks = {level1_clock};
    changes(outer.level2_entry, level1_clock, last, &level2_clocks);
    for (uint64_t level2_clock : level2_clocks) {
      Walk inner = outer;
      uint64_t level2 = entry(inner.level2_entry, level2_clock);
      if (level2 & kEntryValid) {
        inner.result = WalkResult::kMapped;
        inner.address = (level2 & kXlatePageMask) | (address & (kXlatePageBytes - 1));
      } else {
        inner.result = WalkResult::kLevel2Fault;
        inner.address = 0;
      }
      out->push_back(inner);
    }
  }
}

}  // namespace ctc
