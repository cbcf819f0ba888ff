#pragma once

#include <cstdint>

#include "lossless.h"
#include "mem_image.h"

namespace ctc {

constexpr int kNumSlots = 1024;
constexpr int kNumContexts = 8;
constexpr int kSectorBytes = 64;

struct Descriptor {
  bool enable = false;
  uint64_t base = 0;
  uint32_t pitch = 0;  // 512-byte units
  uint32_t texel = 0;  // log2 bytes
  bool compressed = false;
  uint64_t meta = 0;
  uint32_t context = 0;
  uint32_t clear = 0;
  uint32_t version = 0;

  uint32_t texel_bytes() const { return 1u << texel; }
  bool bad_format() const { return compressed && texel != 2; }
  bool same_layout(const Descriptor& other) const;
};

// Register words of a slot, in the order of the slot window.
enum SlotWord {
  kWordBaseLo = 0,
  kWordBaseHi,
  kWordPitch,
  kWordFormat,
  kWordMetaLo,
  kWordMetaHi,
  kWordClear,
  kWordVersion,
  kSlotWords
};

uint32_t slot_word_mask(int word);
uint32_t descriptor_word(const Descriptor& descriptor, int word);
Descriptor descriptor_from_words(const uint32_t words[kSlotWords]);

struct Location {
  uint64_t offset = 0;
  uint64_t tile = 0;
  uint64_t sector = 0;
  uint32_t line = 0;
  uint32_t half = 0;
  uint32_t byte_in_sector = 0;
  uint64_t meta_byte = 0;
  uint32_t meta_nibble = 0;
  uint32_t bank = 0;
};

Location locate(const Descriptor& descriptor, uint32_t x, uint32_t y);

// Byte of a tile at tile row r and byte column c, sector-major.
inline uint32_t tile_byte(uint32_t row, uint32_t column) {
  return ((row >> 2) & 1) * 128 + ((column >> 4) & 1) * 64 + (row & 3) * 16 + (column & 15);
}

// Slice of a tile address, the XOR of the 2-bit groups of bits 39:8.
uint32_t slice_of(uint64_t address);

// Raw texel store into a surface image.
void write_texel(MemoryImage& memory, const Descriptor& descriptor, uint32_t x, uint32_t y,
                 uint64_t value);
uint64_t read_texel(const MemoryImage& memory, const Descriptor& descriptor, uint32_t x,
                    uint32_t y);

// Compressed tile store: payload at the tile address and the code in the metadata nibble.
void write_meta_code(MemoryImage& memory, const Descriptor& descriptor, uint64_t offset,
                     uint8_t code);
uint8_t read_meta_code(const MemoryImage& memory, const Descriptor& descriptor, uint64_t offset);
void write_encoded_tile(MemoryImage& memory, const Descriptor& descriptor, uint32_t tile_x,
                        uint32_t tile_y, uint8_t code, const std::vector<uint8_t>& payload);

inline uint64_t tile_offset(const Descriptor& descriptor, uint32_t tile_x, uint32_t tile_y) {
  return uint64_t(tile_y) * descriptor.pitch * 512 + uint64_t(tile_x) * 256;
}

}  // namespace ctc
