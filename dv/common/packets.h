#pragma once

#include <cstdint>

#include "wide_port.h"

namespace packet {

struct Field {
  int lsb;
  int width;
};

// miss request, L1 to L2
constexpr Field kReqL1{0, 3};
constexpr Field kReqMissId{3, 5};
constexpr Field kReqSlot{8, 10};
constexpr Field kReqVersion{18, 8};
constexpr Field kReqCtx{26, 3};
constexpr Field kReqComp{29, 1};
constexpr Field kReqClear{30, 32};
constexpr Field kReqTile{62, 32};
constexpr Field kReqLine{94, 1};
constexpr Field kReqSector{95, 1};
constexpr Field kReqMetaAddr{96, 40};
constexpr Field kReqMetaNibble{136, 1};
constexpr Field kReqOutdated{137, 1};
constexpr int kReqBits = 138;
constexpr int kReqWords = 5;

// sector fill, L2 to L1
constexpr Field kFillL1{0, 3};
constexpr Field kFillMissId{3, 5};
constexpr Field kFillError{8, 1};
constexpr int kFillDataLsb = 9;
constexpr int kFillBits = 521;
constexpr int kFillWords = 17;

// descriptor record of the commit broadcast
constexpr Field kDescEnable{0, 1};
constexpr Field kDescBase{1, 28};
constexpr Field kDescPitch{29, 16};
constexpr Field kDescTexel{45, 2};
constexpr Field kDescComp{47, 1};
constexpr Field kDescMeta{48, 28};
constexpr Field kDescCtx{76, 3};
constexpr Field kDescClear{79, 32};
constexpr Field kDescVersion{111, 8};
constexpr int kDescWords = 4;

template <typename Words>
void pack(Words& words, Field field, uint64_t value) {
  wide_port::set_field(words, field.lsb, field.width, value);
}

template <typename Words>
uint64_t unpack(const Words& words, Field field) {
  return wide_port::field(words, field.lsb, field.width);
}

}  // namespace packet
