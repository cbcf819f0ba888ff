#pragma once

#include <cstdint>
#include <map>
#include <random>
#include <unordered_map>

namespace xlate {

constexpr uint64_t kAddressMask = (1ull << 40) - 1;
constexpr uint64_t kTableMask = kAddressMask & ~0xfffull;
constexpr uint64_t kPageMask = kAddressMask & ~0xffffull;
constexpr int kLevelEntries = 4096;
constexpr uint64_t kTableBytes = 8ull * kLevelEntries;

// Tables live above this address and data pages below it, so a read on the memory side is a
// walk read exactly when its address is in the table region.
constexpr uint64_t kTableRegion = 0xf000000000ull;

enum Outcome { kMapped, kLevel1Invalid, kLevel2Invalid };

inline uint64_t mix(uint64_t value) {
  value ^= value >> 31;
  value *= 0x9e3779b97f4a7c15ull;
  value ^= value >> 29;
  value *= 0xbf58476d1ce4e5b9ull;
  return value ^ (value >> 32);
}

inline uint32_t level1_index(uint64_t va) { return static_cast<uint32_t>((va >> 28) & 0xfff); }
inline uint32_t level2_index(uint64_t va) { return static_cast<uint32_t>((va >> 16) & 0xfff); }
inline uint32_t page_number(uint64_t va) { return static_cast<uint32_t>((va >> 16) & 0xffffff); }

// words never written read as this, always with VALID clear and random other bits
inline uint64_t unwritten_word(uint64_t address) { return mix(address ^ 0x5151ull) & ~1ull; }

struct Translation {
  Outcome outcome = kLevel1Invalid;
  uint64_t level1_address = 0;
  uint64_t level2_address = 0;
  uint64_t pa = 0;
};

// one context's configuration and page tables between two invalidations
struct TableSet {
  bool enable = false;
  uint64_t base = 0;
  std::unordered_map<uint64_t, uint64_t> words;
  std::map<uint32_t, uint64_t> level2_tables;

  uint64_t word(uint64_t address) const {
    auto found = words.find(address);
    return found == words.end() ? unwritten_word(address) : found->second;
  }

  Translation translate(uint64_t va) const {
    Translation result;
    result.level1_address = (base + 8ull * level1_index(va)) & kAddressMask;
    uint64_t level1 = word(result.level1_address);
    if (!(level1 & 1)) return result;
    result.level2_address = ((level1 & kTableMask) + 8ull * level2_index(va)) & kAddressMask;
    uint64_t level2 = word(result.level2_address);
    if (!(level2 & 1)) {
      result.outcome = kLevel2Invalid;
      return result;
    }
    result.outcome = kMapped;
    result.pa = (level2 & kPageMask) | (va & 0xffff);
    return result;
  }
};

// The memory image of every table area. Table areas are never reused, so the current table
// set of a context and the image agree on every word of its areas.
class TableMemory {
 public:
  explicit TableMemory(uint32_t seed) : random_(seed) { next_area_ = kTableRegion + 0x1000ull * (random_() % 64); }

  uint64_t word(uint64_t address) const {
    auto found = image_.find(address);
    return found == image_.end() ? unwritten_word(address) : found->second;
  }

  void write(TableSet& set, uint64_t address, uint64_t value) {
    set.words[address] = value;
    image_[address] = value;
  }

  // 4 KiB aligned and mostly not 32 KiB aligned, so the entry address add carries
  uint64_t allocate() {
    uint64_t area = next_area_;
    next_area_ += kTableBytes + 0x1000ull * (1 + random_() % 7);
    return area;
  }

  uint64_t junk_high() { return static_cast<uint64_t>(random_() & 0xffffff) << 40; }
  uint64_t junk(uint64_t mask) { return (static_cast<uint64_t>(random_()) << 32 | random_()) & mask; }

  // a level-1 entry pointing at a fresh level-2 table, with the ignored bits filled
  uint64_t level1_entry(uint64_t table) { return junk_high() | table | junk(0xffeull) | 1; }
  uint64_t level2_entry(uint32_t page) { return junk_high() | (static_cast<uint64_t>(page) << 16) | junk(0xfffeull) | 1; }
  uint64_t invalid_entry() { return (junk_high() | junk(kAddressMask)) & ~1ull; }

  // a data page below the table region
  uint32_t data_page() {
    uint32_t page = random_() & 0xffffff;
    if ((page >> 20) == 0xf) page &= 0x7fffff;
    return page;
  }

 private:
  std::mt19937 random_;
  std::unordered_map<uint64_t, uint64_t> image_;
  uint64_t next_area_;
};

}  // namespace xlate
