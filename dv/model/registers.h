#pragma once

#include <cstdint>
#include <vector>

#include "surface.h"

namespace ctc {

constexpr uint32_t kIdValue = 0x43544331u;

namespace reg {
constexpr uint32_t kId = 0x0000;
constexpr uint32_t kStatus = 0x0004;
constexpr uint32_t kControl = 0x0008;
constexpr uint32_t kErrStatus = 0x000C;
constexpr uint32_t kErrIrqEn = 0x0010;
constexpr uint32_t kBeatCap = 0x0014;
constexpr uint32_t kScrubRate = 0x0018;
constexpr uint32_t kStatsCtrl = 0x001C;
constexpr uint32_t kXlateInval = 0x0020;
constexpr uint32_t kXlateFault = 0x0024;
constexpr uint32_t kContextBase = 0x0100;
constexpr uint32_t kWayMask = 0x00;
constexpr uint32_t kWeight = 0x04;
constexpr uint32_t kQuota = 0x08;
constexpr uint32_t kFloor = 0x0C;
constexpr uint32_t kTbRate = 0x10;
constexpr uint32_t kTbDepth = 0x14;
constexpr uint32_t kXlate = 0x18;
constexpr uint32_t kXlateHi = 0x1C;
constexpr uint32_t kStatsBase = 0x1000;
constexpr uint32_t kSlotBase = 0x8000;

inline uint32_t context(int c, uint32_t offset) { return kContextBase + 32 * c + offset; }
inline uint32_t stat(int c, int counter) { return kStatsBase + 64 * c + 8 * counter; }
inline uint32_t slot(int s, int word) { return kSlotBase + 32 * s + 4 * word; }
}  // namespace reg

enum StatCounter {
  kL1Hits = 0,
  kL1Misses,
  kL2Hits,
  kL2Misses,
  kFillBytes,
  kStallCycles,
  kXlateWalks,
  kXlateFaults,
  kNumStats
};

enum ErrorBit {
  kErrSlotDisabled = 0,
  kErrBadFormat,
  kErrDecode,
  kErrRead,
  kErrMetaRead,
  kErrConfig,
  kErrXlate,
  kNumErrorBits
};

// Expected outcome of one AXI4-Lite access. any_response marks accesses whose response
// the contract leaves open.
struct RegisterAccess {
  uint32_t resp = 0;
  bool any_response = false;
  bool data_known = false;
  uint32_t data = 0;
  bool config_error = false;
  bool commit = false;
  int slot = -1;
  Descriptor descriptor;
  bool clears_stats = false;
  // contexts whose translation is invalidated at the B response
  uint32_t invalidates = 0;
};

class RegisterModel {
 public:
  RegisterModel() { reset(); }

  void reset();
  RegisterAccess write(uint32_t address, uint32_t data, uint32_t strobe);
  RegisterAccess read(uint32_t address) const;

  const Descriptor& committed(int slot) const { return committed_[slot]; }
  uint32_t beat_cap() const { return beat_cap_; }
  uint32_t way_mask(int context) const { return way_mask_[context]; }
  uint32_t weight(int context) const { return weight_[context]; }
  uint32_t quota(int context) const { return quota_[context]; }
  uint32_t floor(int context) const { return floor_[context]; }
  int staging_owner() const { return staging_owner_; }
  bool xlate_enable(int context) const { return xlate_[context] & 1; }
  uint64_t xlate_table(int context) const {
    return uint64_t(xlate_hi_[context]) << 32 | (xlate_[context] & 0xFFFFF000u);
  }

 private:
  RegisterAccess write_context(int context, uint32_t offset, uint32_t data);
  RegisterAccess write_slot(int slot, int word, uint32_t data, uint32_t strobe);
  uint32_t slot_committed_word(int slot, int word) const;

  uint32_t control_ = 0;
  uint32_t err_irq_en_ = 0;
  uint32_t beat_cap_ = 128;
  uint32_t scrub_rate_ = 16;
  uint32_t way_mask_[kNumContexts];
  uint32_t weight_[kNumContexts];
  uint32_t quota_[kNumContexts];
  uint32_t floor_[kNumContexts];
  uint32_t tb_rate_[kNumContexts];
  uint32_t tb_depth_[kNumContexts];
  uint32_t xlate_[kNumContexts];
  uint32_t xlate_hi_[kNumContexts];
  std::vector<Descriptor> committed_;
  int staging_owner_ = -1;
  uint32_t staged_[kSlotWords] = {};
  bool staged_valid_[kSlotWords] = {};
};

}  // namespace ctc
