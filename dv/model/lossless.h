#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace ctc {

constexpr int kTileBytes = 256;
constexpr int kTileTexels = 64;
constexpr int kHeaderBits = 48;
constexpr int kMaxCodedBytes = 224;

enum MetaCode : uint8_t {
  kCodeConstant = 0,
  kCodeRaw = 8,
};

struct EncodedTile {
  uint8_t code = kCodeConstant;
  std::vector<uint8_t> payload;  // code x 32 bytes, or 256 for a raw tile
};

struct CodedHeader {
  uint8_t base[4] = {};
  uint8_t width[4] = {};
};

// Bytes of a coded payload with the given residual widths, header included.
size_t coded_size(const uint8_t width[4]);

// Bytes the memory port reads for a code, 0 for constant and reserved codes.
size_t code_read_bytes(uint8_t code);

// Encoder as the format prescribes: constant, smallest coded size, or raw above 224 bytes.
// Padding past the payload in the last 32-byte beat is taken from pad.
EncodedTile encode_tile(const uint8_t raw[kTileBytes], uint32_t clear, uint8_t pad = 0);

// Packs a payload with a chosen header, for tests that need a particular width or a
// payload that does not fit its code. Residuals wider than 8 bits are truncated.
std::vector<uint8_t> pack_payload(const CodedHeader& header, const uint8_t raw[kTileBytes],
                                  size_t total_bytes);

// Decodes one tile. available is the number of payload bytes read from memory.
// Returns false on a decode error (reserved code, width above 8, size above 32 x code).
bool decode_tile(uint8_t code, const uint8_t* payload, size_t available, uint32_t clear,
                 uint8_t out[kTileBytes]);

}  // namespace ctc
