#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "tile_format.h"

namespace l2 {

using tile_format::kCodeConstant;
using tile_format::kCodeRaw;
using tile_format::kTileBytes;
using tile_format::kTileTexels;

using TileBytes = std::array<uint8_t, kTileBytes>;

struct CodedTile {
  uint32_t code = kCodeRaw;
  std::vector<uint8_t> payload;
};

// texel k of a tile sits at raw byte 4k, so the texel list is the raw tile in order
CodedTile encode_tile(const TileBytes& raw);

// the payload is written verbatim, with the header widths given, for decode error cases
CodedTile encode_with_widths(const TileBytes& raw, const uint32_t widths[4], uint32_t code);

// reads code x 32 bytes at the tile address and returns false on a decode error
bool decode_tile(uint32_t code, const uint8_t* memory, uint32_t clear, TileBytes& out);

}  // namespace l2
