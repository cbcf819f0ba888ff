#include "lossless.h"

#include <algorithm>
#include <cstring>

namespace ctc {

namespace {

class BitWriter {
 public:
  explicit BitWriter(std::vector<uint8_t>& bytes) : bytes_(bytes) {}

  void put(uint32_t value, int width) {
    for (int bit = 0; bit < width; bit++, position_++) {
      size_t byte = position_ >> 3;
      if (byte >= bytes_.size()) return;
      uint8_t mask = static_cast<uint8_t>(1u << (position_ & 7));
      if ((value >> bit) & 1u) {
        bytes_[byte] |= mask;
      } else {
        bytes_[byte] &= static_cast<uint8_t>(~mask);
      }
    }
  }

 private:
  std::vector<uint8_t>& bytes_;
  size_t position_ = 0;
};

class BitReader {
 public:
  explicit BitReader(const uint8_t* bytes) : bytes_(bytes) {}

  uint32_t get(int width) {
    uint32_t value = 0;
    for (int bit = 0; bit < width; bit++, position_++) {
      value |= uint32_t((bytes_[position_ >> 3] >> (position_ & 7)) & 1u) << bit;
    }
    return value;
  }

 private:
  const uint8_t* bytes_;
  size_t position_ = 0;
};

int bits_for(uint32_t value) {
  int bits = 0;
  while (value >> bits) bits++;
  return bits;
}

}  // namespace

size_t coded_size(const uint8_t width[4]) {
  size_t group = size_t(width[0]) + width[1] + width[2] + width[3];
  return (kHeaderBits + kTileTexels * group + 7) / 8;
}

size_t code_read_bytes(uint8_t code) {
  if (code >= 1 && code <= 7) return size_t(code) * 32;
  if (code == kCodeRaw) return kTileBytes;
  return 0;
}

std::vector<uint8_t> pack_payload(const CodedHeader& header, const uint8_t raw[kTileBytes],
                                  size_t total_bytes) {
  std::vector<uint8_t> payload(total_bytes, 0);
  BitWriter writer(payload);
  for (int channel = 0; channel < 4; channel++) writer.put(header.base[channel], 8);
  for (int channel = 0; channel < 4; channel++) writer.put(header.width[channel], 4);
  for (int texel = 0; texel < kTileTexels; texel++) {
    for (int channel = 0; channel < 4; channel++) {
      uint32_t residual = uint8_t(raw[4 * texel + channel] - header.base[channel]);
      writer.put(residual, std::min<int>(header.width[channel], 8));
    }
  }
  return payload;
}

EncodedTile encode_tile(const uint8_t raw[kTileBytes], uint32_t clear, uint8_t pad) {
  EncodedTile tile;

  bool constant = true;
  for (int texel = 0; texel < kTileTexels && constant; texel++) {
    for (int channel = 0; channel < 4; channel++) {
      if (raw[4 * texel + channel] != static_cast<uint8_t>(clear >> (8 * channel))) constant = false;
    }
  }
  if (constant) {
    tile.code = kCodeConstant;
    return tile;
  }

  CodedHeader header;
  for (int channel = 0; channel < 4; channel++) {
    uint8_t low = 255;
    uint8_t high = 0;
    for (int texel = 0; texel < kTileTexels; texel++) {
      low = std::min(low, raw[4 * texel + channel]);
      high = std::max(high, raw[4 * texel + channel]);
    }
    header.base[channel] = low;
    header.width[channel] = static_cast<uint8_t>(bits_for(uint32_t(high - low)));
  }

  size_t size = coded_size(header.width);
  if (size > kMaxCodedBytes) {
    tile.code = kCodeRaw;
    tile.payload.assign(raw, raw + kTileBytes);
    return tile;
  }

  tile.code = static_cast<uint8_t>((size + 31) / 32);
  tile.payload = pack_payload(header, raw, size);
  tile.payload.resize(size_t(tile.code) * 32, pad);
  return tile;
}

bool decode_tile(uint8_t code, const uint8_t* payload, size_t available, uint32_t clear,
                 uint8_t out[kTileBytes]) {
  if (code == kCodeConstant) {
    for (int texel = 0; texel < kTileTexels; texel++) {
      for (int channel = 0; channel < 4; channel++) {
        out[4 * texel + channel] = static_cast<uint8_t>(clear >> (8 * channel));
      }
    }
    return true;
  }
  if (code == kCodeRaw) {
    if (available < kTileBytes) return false;
    std::memcpy(out, payload, kTileBytes);
    return true;
  }
  if (code > kCodeRaw) return false;

  size_t limit = size_t(code) * 32;
  if (available < limit) return false;
  BitReader header_reader(payload);
  CodedHeader header;
  for (int channel = 0; channel < 4; channel++) header.base[channel] = header_reader.get(8);
  for (int channel = 0; channel < 4; channel++) {
    header.width[channel] = header_reader.get(4);
    if (header.width[channel] > 8) return false;
  }
  if (coded_size(header.width) > limit) return false;

  BitReader reader(payload);
  reader.get(kHeaderBits);
  for (int texel = 0; texel < kTileTexels; texel++) {
    for (int channel = 0; channel < 4; channel++) {
      uint32_t residual = reader.get(header.width[channel]);
      out[4 * texel + channel] = static_cast<uint8_t>(header.base[channel] + residual);
    }
  }
  return true;
}

}  // namespace ctc
