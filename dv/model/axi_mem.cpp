#include "axi_mem.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace ctc {

AxiMemory::AxiMemory(const MemoryImage& image, uint32_t seed, std::string name)
    : image_(image), name_(std::move(name)), random_(seed) {}

void AxiMemory::reset() {
  reads_.clear();
  by_id_.clear();
  current_ = UINT64_MAX;
  ar_ready_ = false;
  r_ = AxiR();
  ar_pending_ = false;
  taken_clock_ = UINT64_MAX - 1;
  taken_window_cap_ = 0;
  outstanding_beats_ = 0;
  error_reads_.clear();
  read_log_.clear();
}

void AxiMemory::flag(uint64_t now, const std::string& what) {
  if (violation_.empty()) violation_ = name_ + " clock " + std::to_string(now) + ": " + what;
}

void AxiMemory::clock(uint64_t now, const AxiAr& ar, bool r_ready) {
  // a valid address must hold with its payload until taken
  if (ar_pending_) {
    bool same = ar.valid && ar.id == held_ar_.id && ar.addr == held_ar_.addr &&
                ar.len == held_ar_.len && ar.size == held_ar_.size &&
                ar.burst == held_ar_.burst && ar.cache == held_ar_.cache && ar.prot == held_ar_.prot;
    if (!same) flag(now, "read address dropped or changed before it was taken");
  }

  if (r_.valid && r_ready) deliver(now);

  // the cap is judged when the master first offers a read, as it cannot withdraw it. The port holds
  // one issued read behind the read on AR, so a read offered in the clock after a read is taken may
  // have been issued while that read was offered, under any cap in force since the clock before.
  if (ar.valid && !ar_pending_) {
    offered_cap_ = std::max(config.beat_cap, last_cap_);
    if (now == taken_clock_ + 1) offered_cap_ = std::max(offered_cap_, taken_window_cap_);
    window_cap_ = std::max(config.beat_cap, last_cap_);
    offered_clock_ = now;
  }
  if (ar.valid) window_cap_ = std::max(window_cap_, config.beat_cap);
  last_cap_ = config.beat_cap;

  if (ar.valid && ar_ready_) {
    accept(now, ar);
    ar_pending_ = false;
    taken_clock_ = now;
    taken_window_cap_ = window_cap_;
  } else {
    ar_pending_ = ar.valid;
    held_ar_ = ar;
  }

  ar_ready_ = uniform_(random_) < config.ar_ready_rate;
  if (!r_.valid) choose_beat(now);
}

void AxiMemory::accept(uint64_t now, const AxiAr& ar) {
  uint32_t beats = ar.len + 1;
  char text[160];
  std::snprintf(text, sizeof text, "read id %u addr 0x%010llx len %u", ar.id,
                static_cast<unsigned long long>(ar.addr), ar.len);
  std::string what(text);

  if (ar.size != 5) flag(now, what + ": size is not 32 bytes");
  if (ar.burst != 1) flag(now, what + ": burst is not INCR");
  if (ar.cache != 3) flag(now, what + ": cache is not 4'b0011");
  if (ar.prot != 0) flag(now, what + ": prot is not 0");
  if (beats > config.max_beats) flag(now, what + ": burst longer than the largest tile read");
  if (ar.addr & (kBeatBytes - 1)) flag(now, what + ": address not 32-byte aligned");
  if ((ar.addr & 0xFFF) + uint64_t(beats) * kBeatBytes > 0x1000) flag(now, what + ": burst crosses 4 KiB");

  auto& queue = by_id_[ar.id];
  if (!queue.empty()) {
    const Read& older = reads_.at(queue.front());
    bool pair = config.allow_id_pair && queue.size() == 1 && older.record.beats == 1;
    bool chain = config.allow_id_chain;
    for (uint64_t serial : queue) chain &= reads_.at(serial).record.beats == 1;
    if (!pair && !chain) {
      std::string held;
      for (uint64_t serial : queue) {
        const AxiReadRecord& record = reads_.at(serial).record;
        char entry[96];
        std::snprintf(entry, sizeof entry, "%s0x%010llx len %u from clock %llu", held.empty() ? "" : ", ",
                      static_cast<unsigned long long>(record.addr), record.beats - 1,
                      static_cast<unsigned long long>(record.issued));
        held += entry;
      }
      flag(now, what + ": ID reused while reads under it are outstanding (" + held + ")");
    }
  }

  outstanding_beats_ += beats;
  if (outstanding_beats_ > peak_beats_) peak_beats_ = outstanding_beats_;
  uint32_t cap = std::max(config.beat_cap, offered_cap_);
  if (outstanding_beats_ > cap) {
    flag(now, what + ": " + std::to_string(outstanding_beats_) + " beats outstanding above the cap of " +
                  std::to_string(cap));
  }

  Read read;
  read.record.serial = next_serial_++;
  read.record.id = ar.id;
  read.record.addr = ar.addr & kAddressMask;
  read.record.beats = beats;
  read.record.issued = now;
  read.record.offered = offered_clock_;
  read.data.resize(size_t(beats) * kBeatBytes);
  image_.read(read.record.addr, read.data.size(), read.data.data());

  // error injection
  for (auto& rule : rules_) {
    if (rule.count == 0 || !read.record.overlaps(rule.first, rule.last - rule.first + 1)) continue;
    int beat = rule.beat;
    if (beat < 0) beat = rule.first > read.record.addr ? int((rule.first - read.record.addr) / kBeatBytes) : 0;
    if (beat >= int(beats)) beat = int(beats) - 1;
    read.record.error_beat = beat;
    read.record.error_resp = rule.resp;
    if (rule.count > 0) rule.count--;
    break;
  }
  if (read.record.error_beat < 0 && config.error_rate > 0 && uniform_(random_) < config.error_rate) {
    read.record.error_beat = int(random_() % beats);
    read.record.error_resp = (random_() & 1) ? kRespSlvErr : kRespDecErr;
  }

  int span = config.latency_max - config.latency_min + 1;
  read.ready_at = now + config.latency_min + (span > 1 ? random_() % span : 0);
  if (latency_of) {
    int latency = latency_of(read.record);
    if (latency >= 0) read.ready_at = now + uint64_t(latency);
  }

  reads_issued_++;
  if (read.record.error_beat >= 0) error_reads_.push_back(read.record);
  if (config.log_reads) read_log_.push_back(read.record);
  if (on_issue) on_issue(read.record);
  queue.push_back(read.record.serial);
  reads_.emplace(read.record.serial, std::move(read));
}

void AxiMemory::deliver(uint64_t now) {
  auto found = reads_.find(r_serial_);
  Read& read = found->second;
  uint32_t beat = read.record.beats_sent++;
  outstanding_beats_--;
  beats_returned_++;
  if (on_beat) on_beat(read.record, beat);
  r_.valid = false;
  if (beat + 1 < read.record.beats) return;

  read.record.finished = now;
  for (auto& record : error_reads_) {
    if (record.serial == read.record.serial) record.finished = now;
  }
  auto& queue = by_id_[read.record.id];
  queue.pop_front();
  if (queue.empty()) by_id_.erase(read.record.id);
  if (current_ == read.record.serial) current_ = UINT64_MAX;
  reads_.erase(found);
}

void AxiMemory::choose_beat(uint64_t now) {
  if (reads_.empty() || uniform_(random_) >= config.beat_rate) return;

  uint64_t chosen = UINT64_MAX;
  if (!config.interleave && current_ != UINT64_MAX) {
    chosen = current_;
  } else {
    std::vector<uint64_t> ready;
    for (const auto& entry : by_id_) {
      const Read& head = reads_.at(entry.second.front());
      if (head.ready_at <= now + 1) ready.push_back(head.record.serial);
    }
    if (ready.empty()) return;
    chosen = ready[random_() % ready.size()];
    current_ = chosen;
  }

  const Read& read = reads_.at(chosen);
  uint32_t beat = read.record.beats_sent;
  r_.valid = true;
  r_.id = read.record.id;
  std::memcpy(r_.data, read.data.data() + size_t(beat) * kBeatBytes, kBeatBytes);
  r_.resp = int(beat) == read.record.error_beat ? read.record.error_resp : kRespOkay;
  // a failing beat carries no usable data
  if (r_.resp != kRespOkay) {
    for (auto& word : r_.data) word = 0xBAD0BAD0u ^ uint32_t(random_());
  }
  r_.last = beat + 1 == read.record.beats;
  r_serial_ = chosen;
}

}  // namespace ctc
