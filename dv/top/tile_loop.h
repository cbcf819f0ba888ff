#pragma once

#include <cstdint>
#include <vector>

#include "top_tests.h"

namespace top {

inline constexpr uint32_t kTilesAcross = 128;
inline constexpr uint32_t kTexelsPerTile = 8;
// Surfaces of 32-bit texels, 128 tiles across. They are never written, so every read
// returns the address hash of the memory image and no time goes into filling them.
inline Surface tile_surface(TopEnv& env, uint32_t slot, uint32_t context, uint32_t tile_rows) {
  Surface surface;
  surface.slot = slot;
  surface.width = kTilesAcross * kTexelsPerTile;
  surface.height = tile_rows * kTexelsPerTile;
  Descriptor& descriptor = surface.descriptor;
  descriptor.enable = true;
  descriptor.texel = 2;
  descriptor.pitch = kTilesAcross * kTileBytes / 512;
  descriptor.context = context;
  descriptor.clear = env.random_word();
  descriptor.version = env.below(200);
  descriptor.base = env.allocate(surface.data_bytes());
  env.add_region(descriptor.base, surface.data_bytes(), static_cast<int>(context), TopEnv::kRawData);
  return surface;
}

// Quads whose lanes fall on consecutive tiles of a loop, one lane per tile. Each pass over the loop reads
// the next sector of every tile, so a loop of more lines than an L1 holds keeps missing it.
// Four consecutive tiles of a loop that is not limited to one slice fall in four slices.
class TileLoop {
 public:
  TileLoop(const Surface& surface, uint64_t first, uint64_t count, int slice = -1) : surface_(surface) {
    uint64_t total = uint64_t(surface.height / kTexelsPerTile) * kTilesAcross;
    for (uint64_t index = first; index < total && tiles_.size() < count; index++) {
      uint64_t address = surface.descriptor.base + tile_offset(surface.descriptor, index % kTilesAcross,
                                                               static_cast<uint32_t>(index / kTilesAcross));
      if (slice < 0 || slice_of(address) == uint32_t(slice)) tiles_.push_back(static_cast<uint32_t>(index));
    }
  }

  size_t tiles() const { return tiles_.size(); }

  Quad next(TopEnv& env, int lanes = kLanes) {
    Quad quad;
    quad.slot = surface_.slot;
    quad.lane_valid = static_cast<uint8_t>((1u << lanes) - 1);
    for (int lane = 0; lane < lanes; lane++) {
      uint32_t index = tiles_[position_ % tiles_.size()];
      uint32_t sector = static_cast<uint32_t>((position_ / tiles_.size()) % 4);
      position_++;
      quad.x[lane] = static_cast<uint16_t>((index % kTilesAcross) * kTexelsPerTile + (sector & 1) * 4 + env.below(4));
      quad.y[lane] = static_cast<uint16_t>((index / kTilesAcross) * kTexelsPerTile + (sector >> 1) * 4 + env.below(4));
    }
    return quad;
  }

 private:
  Surface surface_;
  std::vector<uint32_t> tiles_;
  uint64_t position_ = 0;
};

}  // namespace top
