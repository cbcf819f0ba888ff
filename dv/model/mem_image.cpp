#include "mem_image.h"

namespace ctc {

uint8_t MemoryImage::background(uint64_t address) {
  uint64_t value = (address & kAddressMask) * 0x9E3779B97F4A7C15ull;
  value ^= value >> 29;
  value *= 0xBF58476D1CE4E5B9ull;
  value ^= value >> 32;
  return static_cast<uint8_t>(value);
}

MemoryImage::Page& MemoryImage::page_for_write(uint64_t page_number) {
  auto found = pages_.find(page_number);
  if (found != pages_.end()) return *found->second;
  auto page = std::make_unique<Page>();
  uint64_t first = page_number * kPageBytes;
  for (uint64_t i = 0; i < kPageBytes; i++) (*page)[i] = background(first + i);
  Page& result = *page;
  pages_.emplace(page_number, std::move(page));
  return result;
}

uint8_t MemoryImage::read_byte(uint64_t address) const {
  address &= kAddressMask;
  auto found = pages_.find(address / kPageBytes);
  if (found == pages_.end()) return background(address);
  return (*found->second)[address % kPageBytes];
}

void MemoryImage::write_byte(uint64_t address, uint8_t value) {
  address &= kAddressMask;
  page_for_write(address / kPageBytes)[address % kPageBytes] = value;
}

void MemoryImage::read(uint64_t address, size_t length, uint8_t* out) const {
  size_t done = 0;
  while (done < length) {
    uint64_t current = (address + done) & kAddressMask;
    uint64_t in_page = current % kPageBytes;
    size_t chunk = static_cast<size_t>(kPageBytes - in_page);
    if (chunk > length - done) chunk = length - done;
    auto found = pages_.find(current / kPageBytes);
    for (size_t i = 0; i < chunk; i++) {
      out[done + i] = found == pages_.end() ? background(current + i) : (*found->second)[in_page + i];
    }
    done += chunk;
  }
}

void MemoryImage::write(uint64_t address, size_t length, const uint8_t* data) {
  for (size_t i = 0; i < length; i++) write_byte(address + i, data[i]);
}

void MemoryImage::fill(uint64_t address, size_t length, uint8_t value) {
  for (size_t i = 0; i < length; i++) write_byte(address + i, value);
}

uint32_t MemoryImage::read_word(uint64_t address) const {
  uint8_t bytes[4];
  read(address, 4, bytes);
  return uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 |
         uint32_t(bytes[3]) << 24;
}

void MemoryImage::write_word(uint64_t address, uint32_t value) {
  for (int i = 0; i < 4; i++) write_byte(address + i, static_cast<uint8_t>(value >> (8 * i)));
}

}  // namespace ctc
