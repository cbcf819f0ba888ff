#include "registers.h"

#include <algorithm>

namespace ctc {

namespace {

RegisterAccess slave_error() {
  RegisterAccess access;
  access.resp = 2;
  access.config_error = true;
  return access;
}

uint32_t merge_bytes(uint32_t old_value, uint32_t data, uint32_t strobe) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++) {
    if ((strobe >> byte) & 1) mask |= 0xFFu << (8 * byte);
  }
  return (old_value & ~mask) | (data & mask);
}

}  // namespace

void RegisterModel::reset() {
  control_ = 0;
  err_irq_en_ = 0;
  beat_cap_ = 128;
  scrub_rate_ = 16;
  for (int c = 0; c < kNumContexts; c++) {
    way_mask_[c] = 0xFFFF;
    weight_[c] = 1;
    quota_[c] = 64;
    floor_[c] = 0;
    tb_rate_[c] = 256;
    tb_depth_[c] = 1024;
    xlate_[c] = 0;
    xlate_hi_[c] = 0;
  }
  committed_.assign(kNumSlots, Descriptor());
  staging_owner_ = -1;
  for (int word = 0; word < kSlotWords; word++) {
    staged_[word] = 0;
    staged_valid_[word] = false;
  }
}

uint32_t RegisterModel::slot_committed_word(int slot, int word) const {
  return descriptor_word(committed_[slot], word);
}

RegisterAccess RegisterModel::write(uint32_t address, uint32_t data, uint32_t strobe) {
  address &= 0xFFFC;
  RegisterAccess access;

  if (address >= reg::kSlotBase && address < reg::kSlotBase + 32 * kNumSlots) {
    return write_slot((address - reg::kSlotBase) / 32, ((address - reg::kSlotBase) % 32) / 4, data, strobe);
  }
  if (address >= reg::kContextBase && address < reg::kContextBase + 32 * kNumContexts) {
    return write_context((address - reg::kContextBase) / 32, (address - reg::kContextBase) % 32, data);
  }
  if (address >= reg::kStatsBase && address < reg::kStatsBase + 64 * kNumContexts) {
    return slave_error();
  }

  switch (address) {
    case reg::kId:
    case reg::kStatus:
      return access;
    case reg::kControl:
      if ((data & 3) == 3) return slave_error();
      control_ = data & 0x773;
      return access;
    case reg::kErrStatus:
      return access;
    case reg::kErrIrqEn:
      err_irq_en_ = data & 0x7F;
      return access;
    case reg::kBeatCap: {
      uint32_t cap = data & 0x3FF;
      if (cap < 8 || cap > 512) return slave_error();
      beat_cap_ = cap;
      return access;
    }
    case reg::kScrubRate: {
      uint32_t rate = data & 0x1FF;
      if (rate < 1 || rate > 256) return slave_error();
      scrub_rate_ = rate;
      return access;
    }
    case reg::kStatsCtrl:
      access.clears_stats = data & 1;
      return access;
    case reg::kXlateInval:
      access.invalidates = data & 0xFF;
      return access;
    case reg::kXlateFault:
      return access;
    default:
      return slave_error();
  }
}

RegisterAccess RegisterModel::write_context(int context, uint32_t offset, uint32_t data) {
  RegisterAccess access;
  auto reserve = [](uint32_t floor_value) { return std::max<uint32_t>(floor_value, 1); };

  switch (offset) {
    case reg::kWayMask:
      way_mask_[context] = data & 0xFFFF;
      return access;
    case reg::kWeight:
      if ((data & 0xF) == 0) return slave_error();
      weight_[context] = data & 0xF;
      return access;
    case reg::kQuota: {
      uint32_t quota = data & 0x7F;
      if (quota < 1 || quota > 64 || floor_[context] > quota) return slave_error();
      quota_[context] = quota;
      return access;
    }
    case reg::kFloor: {
      uint32_t floor_value = data & 0x7F;
      if (floor_value > quota_[context]) return slave_error();
      uint32_t sum = 0;
      for (int c = 0; c < kNumContexts; c++) sum += reserve(c == context ? floor_value : floor_[c]);
      if (sum > 64) return slave_error();
      floor_[context] = floor_value;
      return access;
    }
    case reg::kTbRate: {
      uint32_t rate = data & 0x1FF;
      if (rate < 1 || rate > 256) return slave_error();
      tb_rate_[context] = rate;
      return access;
    }
    case reg::kTbDepth: {
      uint32_t depth = data & 0xFFFF;
      if (depth < 8) return slave_error();
      tb_depth_[context] = depth;
      return access;
    }
    case reg::kXlate:
      xlate_[context] = data & 0xFFFFF001u;
      access.invalidates = 1u << context;
      return access;
    case reg::kXlateHi:
      xlate_hi_[context] = data & 0xFF;
      access.invalidates = 1u << context;
      return access;
    default:
      return slave_error();
  }
}

RegisterAccess RegisterModel::write_slot(int slot, int word, uint32_t data, uint32_t strobe) {
  RegisterAccess access;

  if (word != kWordVersion) {
    bool holds_words = staging_owner_ >= 0;
    if (holds_words && staging_owner_ != slot) return slave_error();
    uint32_t old_value = staged_valid_[word] ? staged_[word] : slot_committed_word(slot, word);
    staged_[word] = merge_bytes(old_value, data, strobe) & slot_word_mask(word);
    staged_valid_[word] = true;
    staging_owner_ = slot;
    return access;
  }

  uint32_t words[kSlotWords];
  for (int w = 0; w < kSlotWords; w++) {
    words[w] = slot_committed_word(slot, w);
    if (staging_owner_ == slot && staged_valid_[w]) words[w] = staged_[w];
  }
  if (strobe & 1) words[kWordVersion] = data & 0xFF;
  committed_[slot] = descriptor_from_words(words);
  if (staging_owner_ == slot) {
    staging_owner_ = -1;
    for (int w = 0; w < kSlotWords; w++) staged_valid_[w] = false;
  }
  access.commit = true;
  access.slot = slot;
  access.descriptor = committed_[slot];
  return access;
}

RegisterAccess RegisterModel::read(uint32_t address) const {
  address &= 0xFFFC;
  RegisterAccess access;
  access.data_known = true;

  if (address >= reg::kSlotBase && address < reg::kSlotBase + 32 * kNumSlots) {
    access.data = slot_committed_word((address - reg::kSlotBase) / 32, ((address - reg::kSlotBase) % 32) / 4);
    return access;
  }
  if (address >= reg::kContextBase && address < reg::kContextBase + 32 * kNumContexts) {
    int c = (address - reg::kContextBase) / 32;
    switch ((address - reg::kContextBase) % 32) {
      case reg::kWayMask:
        access.data = way_mask_[c];
        break;
      case reg::kWeight:
        access.data = weight_[c];
        break;
      case reg::kQuota:
        access.data = quota_[c];
        break;
      case reg::kFloor:
        access.data = floor_[c];
        break;
      case reg::kTbRate:
        access.data = tb_rate_[c];
        break;
      case reg::kTbDepth:
        access.data = tb_depth_[c];
        break;
      case reg::kXlate:
        access.data = xlate_[c];
        break;
      case reg::kXlateHi:
        access.data = xlate_hi_[c];
        break;
      default:
        access.data = 0;
        break;
    }
    return access;
  }
  if (address >= reg::kStatsBase && address < reg::kStatsBase + 64 * kNumContexts) {
    if ((address - reg::kStatsBase) % 64 >= 8 * kNumStats) return slave_error();
    access.data_known = false;
    return access;
  }

  switch (address) {
    case reg::kId:
      access.data = kIdValue;
      return access;
    case reg::kControl:
      access.data = control_;
      return access;
    case reg::kErrIrqEn:
      access.data = err_irq_en_;
      return access;
    case reg::kBeatCap:
      access.data = beat_cap_;
      return access;
    case reg::kScrubRate:
      access.data = scrub_rate_;
      return access;
    case reg::kStatus:
    case reg::kErrStatus:
      access.data_known = false;
      return access;
    case reg::kStatsCtrl:
    case reg::kXlateInval:
      access.data = 0;
      return access;
    case reg::kXlateFault:
      access.data_known = false;
      return access;
    default: {
      RegisterAccess error = slave_error();
      return error;
    }
  }
}

}  // namespace ctc
