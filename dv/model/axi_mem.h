#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "mem_image.h"

namespace ctc {

constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlvErr = 2;
constexpr uint32_t kRespDecErr = 3;
constexpr int kBeatBytes = 32;
constexpr int kBeatWords = kBeatBytes / 4;

struct AxiAr {
  bool valid = false;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t len = 0;
  uint32_t size = 5;
  uint32_t burst = 1;
  uint32_t cache = 3;
  uint32_t prot = 0;
};

struct AxiR {
  bool valid = false;
  uint32_t id = 0;
  uint32_t data[kBeatWords] = {};
  uint32_t resp = kRespOkay;
  bool last = false;
};

// Reads that overlap [first, last] answer with resp on one beat: the beat that covers
// address first, or the given beat. count limits how many reads the rule hits (-1: every read).
struct AxiErrorRule {
  uint64_t first = 0;
  uint64_t last = 0;
  uint32_t resp = kRespSlvErr;
  int count = 1;
  int beat = -1;
};

struct AxiReadRecord {
  uint64_t serial = 0;
  uint32_t id = 0;
  uint64_t addr = 0;
  uint32_t beats = 0;
  uint64_t issued = 0;
  uint64_t offered = 0;
  uint64_t finished = UINT64_MAX;
  int error_beat = -1;
  uint32_t error_resp = kRespOkay;
  uint32_t beats_sent = 0;

  bool overlaps(uint64_t first, uint64_t length) const {
    return addr < first + length && first < addr + uint64_t(beats) * kBeatBytes;
  }
};

struct AxiMemoryConfig {
  int latency_min = 100;
  int latency_max = 300;
  double ar_ready_rate = 0.7;
  double beat_rate = 0.9;
  double error_rate = 0.0;
  bool interleave = true;
  uint32_t beat_cap = 256;
  uint32_t max_beats = 8;
  // a 1-beat read may be followed under its ID by one more read before it returns
  bool allow_id_pair = true;
  // with translation, any number of 1-beat reads (metadata and walk reads) may be outstanding
  // under an ID when another read is issued under it
  bool allow_id_chain = false;
  // keep a record of every read accepted, for checks of the addresses read after a clock
  bool log_reads = false;
};

// Per-clock AXI4 read slave over a MemoryImage. Outputs are valid before the edge; clock()
// takes the master's outputs sampled before the same edge, completes the handshakes and
// chooses the next outputs. Data is captured from the image when the address is accepted.
class AxiMemory {
 public:
  AxiMemory(const MemoryImage& image, uint32_t seed, std::string name);

  AxiMemoryConfig config;
  std::function<void(const AxiReadRecord&)> on_issue;
  std::function<void(const AxiReadRecord&, uint32_t beat)> on_beat;
  // Latency of one read from its acceptance to its first beat, or negative for the random one.
  // The random latency is drawn either way, so that setting it leaves other reads unchanged.
  std::function<int(const AxiReadRecord&)> latency_of;

  void reset();
  void add_error(const AxiErrorRule& rule) { rules_.push_back(rule); }
  void clear_errors() { rules_.clear(); }

  bool ar_ready() const { return ar_ready_; }
  const AxiR& r() const { return r_; }
  void clock(uint64_t now, const AxiAr& ar, bool r_ready);

  bool idle() const { return reads_.empty(); }
  uint32_t outstanding_beats() const { return outstanding_beats_; }
  uint32_t peak_beats() const { return peak_beats_; }
  uint64_t beats_returned() const { return beats_returned_; }
  uint64_t reads_issued() const { return reads_issued_; }

  // Every read that carries an error, finished or not, since the last reset.
  const std::vector<AxiReadRecord>& error_reads() const { return error_reads_; }
  // Every read accepted while log_reads was set, since the last reset.
  const std::vector<AxiReadRecord>& read_log() const { return read_log_; }
  // First protocol violation seen, empty while clean.
  const std::string& violation() const { return violation_; }

 private:
  struct Read {
    AxiReadRecord record;
    uint64_t ready_at = 0;
    std::vector<uint8_t> data;
  };

  void accept(uint64_t now, const AxiAr& ar);
  void deliver(uint64_t now);
  void choose_beat(uint64_t now);
  void flag(uint64_t now, const std::string& what);

  const MemoryImage& image_;
  std::string name_;
  std::mt19937 random_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  std::vector<AxiErrorRule> rules_;

  std::map<uint64_t, Read> reads_;
  std::map<uint32_t, std::deque<uint64_t>> by_id_;
  uint64_t next_serial_ = 0;
  uint64_t current_ = UINT64_MAX;  // burst in progress when not interleaving
  bool ar_ready_ = false;
  AxiR r_;
  uint64_t r_serial_ = 0;
  AxiAr held_ar_;
  bool ar_pending_ = false;
  uint32_t offered_cap_ = 0;
  uint64_t offered_clock_ = 0;
  uint32_t last_cap_ = 0;
  uint32_t window_cap_ = 0;
  uint32_t taken_window_cap_ = 0;
  uint64_t taken_clock_ = UINT64_MAX - 1;
  uint32_t outstanding_beats_ = 0;
  uint32_t peak_beats_ = 0;
  uint64_t beats_returned_ = 0;
  uint64_t reads_issued_ = 0;
  std::vector<AxiReadRecord> error_reads_;
  std::vector<AxiReadRecord> read_log_;
  std::string violation_;
};

}  // namespace ctc
