#include "surface.h"

namespace ctc {

bool Descriptor::same_layout(const Descriptor& other) const {
  return enable == other.enable && base == other.base && pitch == other.pitch &&
         texel == other.texel && compressed == other.compressed && meta == other.meta &&
         clear == other.clear;
}

uint32_t slot_word_mask(int word) {
  switch (word) {
    case kWordBaseLo:
    case kWordMetaLo:
      return 0xFFFFF000u;
    case kWordBaseHi:
    case kWordMetaHi:
    case kWordVersion:
      return 0xFFu;
    case kWordPitch:
      return 0xFFFFu;
    case kWordFormat:
      return 0x717u;
    case kWordClear:
      return 0xFFFFFFFFu;
    default:
      return 0;
  }
}

uint32_t descriptor_word(const Descriptor& descriptor, int word) {
  switch (word) {
    case kWordBaseLo:
      return static_cast<uint32_t>(descriptor.base) & 0xFFFFF000u;
    case kWordBaseHi:
      return static_cast<uint32_t>(descriptor.base >> 32) & 0xFFu;
    case kWordPitch:
      return descriptor.pitch & 0xFFFFu;
    case kWordFormat:
      return (descriptor.enable ? 1u : 0u) | (descriptor.texel & 3u) << 1 |
             (descriptor.compressed ? 1u : 0u) << 4 | (descriptor.context & 7u) << 8;
    case kWordMetaLo:
      return static_cast<uint32_t>(descriptor.meta) & 0xFFFFF000u;
    case kWordMetaHi:
      return static_cast<uint32_t>(descriptor.meta >> 32) & 0xFFu;
    case kWordClear:
      return descriptor.clear;
    case kWordVersion:
      return descriptor.version & 0xFFu;
    default:
      return 0;
  }
}

Descriptor descriptor_from_words(const uint32_t words[kSlotWords]) {
  Descriptor descriptor;
  descriptor.base = (uint64_t(words[kWordBaseHi] & 0xFFu) << 32) | (words[kWordBaseLo] & 0xFFFFF000u);
  descriptor.pitch = words[kWordPitch] & 0xFFFFu;
  descriptor.enable = words[kWordFormat] & 1u;
  descriptor.texel = (words[kWordFormat] >> 1) & 3u;
  descriptor.compressed = (words[kWordFormat] >> 4) & 1u;
  descriptor.context = (words[kWordFormat] >> 8) & 7u;
  descriptor.meta = (uint64_t(words[kWordMetaHi] & 0xFFu) << 32) | (words[kWordMetaLo] & 0xFFFFF000u);
  descriptor.clear = words[kWordClear];
  descriptor.version = words[kWordVersion] & 0xFFu;
  return descriptor;
}

Location locate(const Descriptor& descriptor, uint32_t x, uint32_t y) {
  Location location;
  uint64_t byte_x = uint64_t(x) << descriptor.texel;
  uint64_t tile_x = byte_x >> 5;
  uint64_t tile_y = y >> 3;
  location.offset = tile_y * descriptor.pitch * 512 + tile_x * 256;
  location.tile = (descriptor.base + location.offset) & kAddressMask;
  location.line = (y >> 2) & 1;
  location.half = (byte_x >> 4) & 1;
  location.sector = location.tile + location.line * 128 + location.half * 64;
  location.byte_in_sector = (y & 3) * 16 + (byte_x & 15);
  location.meta_byte = (descriptor.meta + (location.offset >> 9)) & kAddressMask;
  location.meta_nibble = (location.offset >> 8) & 1;
  location.bank = (location.sector >> 7) & 3;
  return location;
}

uint32_t slice_of(uint64_t address) {
  uint32_t slice = 0;
  for (int bit = 8; bit < 40; bit += 2) slice ^= (address >> bit) & 3;
  return slice;
}

void write_texel(MemoryImage& memory, const Descriptor& descriptor, uint32_t x, uint32_t y,
                 uint64_t value) {
  Location location = locate(descriptor, x, y);
  for (uint32_t i = 0; i < descriptor.texel_bytes(); i++) {
    memory.write_byte(location.sector + location.byte_in_sector + i,
                      static_cast<uint8_t>(value >> (8 * i)));
  }
}

uint64_t read_texel(const MemoryImage& memory, const Descriptor& descriptor, uint32_t x,
                    uint32_t y) {
  Location location = locate(descriptor, x, y);
  uint64_t value = 0;
  for (uint32_t i = 0; i < descriptor.texel_bytes(); i++) {
    value |= uint64_t(memory.read_byte(location.sector + location.byte_in_sector + i)) << (8 * i);
  }
  return value;
}

void write_meta_code(MemoryImage& memory, const Descriptor& descriptor, uint64_t offset,
                     uint8_t code) {
  uint64_t address = descriptor.meta + (offset >> 9);
  uint8_t byte = memory.read_byte(address);
  if ((offset >> 8) & 1) {
    byte = static_cast<uint8_t>((byte & 0x0F) | (code & 0xF) << 4);
  } else {
    byte = static_cast<uint8_t>((byte & 0xF0) | (code & 0xF));
  }
  memory.write_byte(address, byte);
}

uint8_t read_meta_code(const MemoryImage& memory, const Descriptor& descriptor, uint64_t offset) {
  uint8_t byte = memory.read_byte(descriptor.meta + (offset >> 9));
  return ((offset >> 8) & 1) ? byte >> 4 : byte & 0xF;
}

void write_encoded_tile(MemoryImage& memory, const Descriptor& descriptor, uint32_t tile_x,
                        uint32_t tile_y, uint8_t code, const std::vector<uint8_t>& payload) {
  uint64_t offset = tile_offset(descriptor, tile_x, tile_y);
  write_meta_code(memory, descriptor, offset, code);
  if (!payload.empty()) memory.write(descriptor.base + offset, payload.size(), payload.data());
}

}  // namespace ctc
