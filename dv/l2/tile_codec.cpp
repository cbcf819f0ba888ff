#include "tile_codec.h"

#include <algorithm>

namespace l2 {

namespace {

using tile_format::kHeaderBits;
constexpr uint32_t kLargestCoded = 224;

class BitWriter {
 public:
  explicit BitWriter(std::vector<uint8_t>& bytes) : bytes_(bytes) {}

  void put(uint32_t value, uint32_t width) {
    for (uint32_t bit = 0; bit < width; bit++) {
      size_t byte = position_ >> 3;
      if (byte >= bytes_.size()) bytes_.push_back(0);
      if ((value >> bit) & 1) bytes_[byte] |= uint8_t(1u << (position_ & 7));
      position_++;
    }
  }

 private:
  std::vector<uint8_t>& bytes_;
  size_t position_ = 0;
};

uint32_t width_of(uint32_t value) {
  uint32_t width = 0;
  while (value >> width) width++;
  return width;
}

uint32_t get_bits(const uint8_t* stream, uint32_t position, uint32_t width) {
  uint32_t value = 0;
  for (uint32_t bit = 0; bit < width; bit++) {
    uint32_t index = position + bit;
    value |= uint32_t((stream[index >> 3] >> (index & 7)) & 1) << bit;
  }
  return value;
}

uint8_t channel(const TileBytes& raw, int texel, int lane) { return raw[4 * texel + lane]; }

}  // namespace

CodedTile encode_with_widths(const TileBytes& raw, const uint32_t widths[4], uint32_t code) {
  uint8_t base[4];
  for (int lane = 0; lane < 4; lane++) {
    base[lane] = 255;
    for (int texel = 0; texel < kTileTexels; texel++) base[lane] = std::min(base[lane], channel(raw, texel, lane));
  }

  CodedTile coded;
  coded.code = code;
  BitWriter writer(coded.payload);
  for (int lane = 0; lane < 4; lane++) writer.put(base[lane], 8);
  for (int lane = 0; lane < 4; lane++) writer.put(widths[lane], 4);
  for (int texel = 0; texel < kTileTexels; texel++) {
    for (int lane = 0; lane < 4; lane++) {
      uint32_t residual = uint8_t(channel(raw, texel, lane) - base[lane]);
      writer.put(residual, std::min<uint32_t>(widths[lane], 8));
    }
  }
  return coded;
}

CodedTile encode_tile(const TileBytes& raw) {
  uint32_t widths[4];
  uint32_t total = 0;
  for (int lane = 0; lane < 4; lane++) {
    uint8_t low = 255;
    uint8_t high = 0;
    for (int texel = 0; texel < kTileTexels; texel++) {
      low = std::min(low, channel(raw, texel, lane));
      high = std::max(high, channel(raw, texel, lane));
    }
    widths[lane] = width_of(uint32_t(high - low));
    total += widths[lane];
  }

  uint32_t size = (kHeaderBits + kTileTexels * total + 7) / 8;
  if (size > kLargestCoded) {
    CodedTile coded;
    coded.code = kCodeRaw;
    coded.payload.assign(raw.begin(), raw.end());
    return coded;
  }
  return encode_with_widths(raw, widths, (size + 31) / 32);
}

bool decode_tile(uint32_t code, const uint8_t* memory, uint32_t clear, TileBytes& out) {
  if (code == kCodeConstant) {
    for (int texel = 0; texel < kTileTexels; texel++) {
      for (int lane = 0; lane < 4; lane++) out[4 * texel + lane] = uint8_t(clear >> (8 * lane));
    }
    return true;
  }
  if (code == kCodeRaw) {
    std::copy(memory, memory + kTileBytes, out.begin());
    return true;
  }
  if (code > kCodeRaw) return false;

  uint32_t base[4];
  uint32_t widths[4];
  uint32_t total = 0;
  for (int lane = 0; lane < 4; lane++) {
    base[lane] = get_bits(memory, 8 * lane, 8);
    widths[lane] = get_bits(memory, 32 + 4 * lane, 4);
    if (widths[lane] > 8) return false;
    total += widths[lane];
  }
  uint32_t size = (kHeaderBits + kTileTexels * total + 7) / 8;
  if (size > 32 * code) return false;

  uint32_t position = kHeaderBits;
  for (int texel = 0; texel < kTileTexels; texel++) {
    for (int lane = 0; lane < 4; lane++) {
      uint32_t residual = get_bits(memory, position, widths[lane]);
      position += widths[lane];
      out[4 * texel + lane] = uint8_t(base[lane] + residual);
    }
  }
  return true;
}

}  // namespace l2
