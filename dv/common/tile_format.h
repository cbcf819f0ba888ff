#pragma once

#include <cstddef>
#include <cstdint>

namespace tile_format {

constexpr int kTileBytes = 256;
constexpr int kTileTexels = 64;
constexpr int kHeaderBits = 48;
constexpr int kBeatBits = 256;

// metadata codes, with 1 to 7 the coded lengths in 32-byte beats and 9 to 15 reserved
constexpr uint32_t kCodeConstant = 0;
constexpr uint32_t kCodeRaw = 8;

// input kinds of the decompressor
constexpr uint32_t kKindRaw = 0;
constexpr uint32_t kKindCoded = 1;
constexpr uint32_t kKindConstant = 2;
constexpr uint32_t kKindFailed = 3;

inline uint32_t kind_of(uint32_t code) {
  if (code == kCodeConstant) return kKindConstant;
  if (code == kCodeRaw) return kKindRaw;
  if (code < kCodeRaw) return kKindCoded;
  return kKindFailed;
}

inline const char* kind_name(uint32_t kind) {
  static const char* names[] = {"raw", "coded", "constant", "failed"};
  return names[kind & 3];
}

// the 48-bit header at the start of a payload, with the four 4-bit widths in bits 47:32
inline uint64_t header_of(const uint8_t* payload, size_t size) {
  uint64_t header = 0;
  for (size_t byte = 0; byte < 6 && byte < size; byte++) header |= uint64_t(payload[byte]) << (8 * byte);
  return header;
}

inline uint32_t widths_of(uint64_t header) { return uint32_t(header >> 32) & 0xFFFF; }

inline uint32_t width_sum(uint32_t widths) {
  uint32_t sum = 0;
  for (int channel = 0; channel < 4; channel++) sum += (widths >> (4 * channel)) & 15;
  return sum;
}

struct Beats {
  uint32_t first = 0;
  uint32_t last = 0;
};

// sector s of a coded tile with W residual bits per texel spans bits 48 + 16sW to 48 + 16(s+1)W - 1
inline Beats coded_sector_beats(uint32_t sector, uint32_t group) {
  uint32_t start = kHeaderBits + 16 * sector * group;
  uint32_t end = start + 16 * group - 1;
  return {start / kBeatBits, end / kBeatBits};
}

inline Beats raw_sector_beats(uint32_t sector) { return {2 * sector, 2 * sector + 1}; }

// Channel j of every texel lies within widths[j] bits above a random base, with texel 0 at the base
// and texel 1 at the top. A channel of width 0 takes no residual draws, which the seeds of the
// compressed-tile tests depend on.
template <typename Below>
void texels_with_widths(const uint32_t widths[4], Below below, uint8_t* raw) {
  for (int channel = 0; channel < 4; channel++) {
    uint32_t base = below(256 - (1u << widths[channel]) + 1);
    for (int texel = 0; texel < kTileTexels; texel++) {
      uint32_t residual = widths[channel] ? below(1u << widths[channel]) : 0;
      if (texel == 0) residual = 0;
      if (texel == 1) residual = (1u << widths[channel]) - 1;
      raw[4 * texel + channel] = uint8_t(base + residual);
    }
  }
}

}  // namespace tile_format
