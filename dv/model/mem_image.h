#pragma once

#include <array>
#include <cstddef>
#include <cstdint>
#include <memory>
#include <unordered_map>

namespace ctc {

constexpr uint64_t kAddressMask = (uint64_t(1) << 40) - 1;

// Sparse byte image of the 40-bit memory. Bytes never written read as a fixed hash of
// their address, so a read of the wrong place still returns recognisable garbage.
class MemoryImage {
 public:
  static constexpr uint64_t kPageBytes = 4096;

  uint8_t read_byte(uint64_t address) const;
  void write_byte(uint64_t address, uint8_t value);
  void read(uint64_t address, size_t length, uint8_t* out) const;
  void write(uint64_t address, size_t length, const uint8_t* data);
  void fill(uint64_t address, size_t length, uint8_t value);
  uint32_t read_word(uint64_t address) const;
  void write_word(uint64_t address, uint32_t value);
  void clear() { pages_.clear(); }

  static uint8_t background(uint64_t address);

 private:
  using Page = std::array<uint8_t, kPageBytes>;
  Page& page_for_write(uint64_t page_number);

  std::unordered_map<uint64_t, std::unique_ptr<Page>> pages_;
};

}  // namespace ctc
