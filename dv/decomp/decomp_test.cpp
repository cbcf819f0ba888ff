#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "harness.h"
#include "locator.h"
#include "lossless.h"
#include "report.h"
#include "test_list.h"
#include "tile_format.h"

namespace {

using namespace tile_format;
using wide_port::field;

constexpr int kBeatBytes = 32;
constexpr int kTileBeats = 8;
constexpr int kWindowBeats = 3;
constexpr int kSectorBytes = 64;
constexpr int kSectors = 4;
constexpr uint64_t kLatencyBound = 3;
constexpr uint32_t kTagMask = 0xFFFF;
constexpr uint64_t kWatchdog = 2000;
constexpr int kFailuresPrinted = 12;

using Stream = std::array<uint8_t, kTileBytes>;
using SectorBytes = std::array<uint8_t, kSectorBytes>;

// a tile as it sits in the fill storage: beats past the read hold whatever was there before
struct Tile {
  uint32_t code = 0;
  uint32_t clear = 0;
  Stream stream{};
  Stream decoded{};
  bool decodable = false;

  uint64_t header() const { return header_of(stream.data(), stream.size()); }
  uint32_t widths() const { return widths_of(header()); }
};

struct Job {
  const Tile* tile = nullptr;
  uint32_t kind = 0;
  uint32_t sector = 0;
  uint32_t tag = 0;
  uint64_t accepted = 0;
  uint64_t first_valid = 0;
};

// sector placement computed from the format, independent of the design
struct Placement {
  bool error = false;
  bool beats_known = false;
  uint32_t first_beat = 0;
  uint32_t last_beat = 0;
};

Placement place(uint32_t kind, uint32_t sector, uint32_t code, uint32_t widths) {
  Placement placement;
  if (kind == kKindRaw) {
    Beats beats = raw_sector_beats(sector);
    placement.beats_known = true;
    placement.first_beat = beats.first;
    placement.last_beat = beats.last;
    return placement;
  }
  if (kind != kKindCoded) return placement;
  uint8_t width[4];
  uint32_t group = 0;
  for (int channel = 0; channel < 4; channel++) {
    width[channel] = uint8_t((widths >> (4 * channel)) & 15);
    if (width[channel] > 8) placement.error = true;
    group += width[channel];
  }
  if (placement.error || ctc::coded_size(width) > size_t(code) * kBeatBytes) {
    placement.error = true;
    return placement;
  }
  if (group == 0) return placement;
  Beats beats = coded_sector_beats(sector, group);
  placement.beats_known = true;
  placement.first_beat = beats.first;
  placement.last_beat = beats.last;
  return placement;
}

class DecompBench {
 public:
  DecompBench(uint32_t seed, const std::string& name) : bench(seed), failures_(name, kFailuresPrinted) {}

  Bench bench;
  double valid_rate = 1.0;
  double ready_rate = 1.0;
  bool check_latency = false;

  bool chance(double probability) { return bench.chance(probability); }
  uint32_t below(uint32_t limit) { return bench.below(limit); }
  uint32_t word() { return bench.word(); }

  void fail(const std::string& message) { failures_.add(bench.cycle(), message); }
  bool ok() const { return failures_.ok(); }
  std::string summary() const { return failures_.summary(); }
  uint64_t sectors() const { return decoded_; }
  uint64_t worst_latency() const { return worst_latency_; }
  uint64_t bubbles() const { return bubbles_; }

  // tiles

  Tile* keep(const Tile& tile) {
    tiles_.push_back(std::make_unique<Tile>(tile));
    return tiles_.back().get();
  }

  void finish_tile(Tile& tile, size_t bytes) {
    for (size_t byte = bytes; byte < size_t(kTileBytes); byte++) tile.stream[byte] = uint8_t(word());
    tile.decodable = ctc::decode_tile(uint8_t(tile.code), tile.stream.data(), kTileBytes, tile.clear,
                                      tile.decoded.data());
  }

  // texels whose channel j spans exactly width[j] bits above its base
  std::array<uint8_t, kTileBytes> texels(const uint32_t width[4]) {
    std::array<uint8_t, kTileBytes> raw{};
    for (int channel = 0; channel < 4; channel++) {
      uint32_t bits = std::min<uint32_t>(width[channel], 8);
      uint32_t span = (1u << bits) - 1;
      uint32_t base = below(256 - span);
      for (int texel = 0; texel < ctc::kTileTexels; texel++) {
        uint32_t residual = below(span + 1);
        if (texel == 0) residual = 0;
        if (texel == 1) residual = span;
        raw[4 * texel + channel] = uint8_t(base + residual);
      }
    }
    for (int swap = 0; swap < 16; swap++) {
      int from = int(below(ctc::kTileTexels));
      int to = int(below(ctc::kTileTexels));
      for (int channel = 0; channel < 4; channel++) std::swap(raw[4 * from + channel], raw[4 * to + channel]);
    }
    return raw;
  }

  // encoded by the reference encoder, so the code follows from the widths
  const Tile* encoded_tile(const uint32_t width[4]) {
    Tile tile;
    tile.clear = word();
    auto raw = texels(width);
    ctc::EncodedTile encoded = ctc::encode_tile(raw.data(), tile.clear, uint8_t(word()));
    tile.code = encoded.code;
    std::copy(encoded.payload.begin(), encoded.payload.end(), tile.stream.begin());
    finish_tile(tile, encoded.payload.size());
    return keep(tile);
  }

  const Tile* constant_tile() {
    Tile tile;
    tile.clear = word();
    tile.code = ctc::kCodeConstant;
    finish_tile(tile, 0);
    return keep(tile);
  }

  const Tile* reserved_tile(uint32_t code) {
    Tile tile;
    tile.clear = word();
    tile.code = code;
    finish_tile(tile, 0);
    return keep(tile);
  }

  // a header with the given widths in front of code x 32 bytes, whether the residuals fit or not
  const Tile* packed_tile(const uint32_t width[4], uint32_t code) {
    Tile tile;
    tile.clear = word();
    tile.code = code;
    auto raw = texels(width);
    ctc::CodedHeader header;
    for (int channel = 0; channel < 4; channel++) {
      header.width[channel] = uint8_t(width[channel]);
      uint8_t low = 255;
      for (int texel = 0; texel < ctc::kTileTexels; texel++) low = std::min(low, raw[4 * texel + channel]);
      header.base[channel] = low;
    }
    std::vector<uint8_t> payload = ctc::pack_payload(header, raw.data(), size_t(code) * kBeatBytes);
    std::copy(payload.begin(), payload.end(), tile.stream.begin());
    finish_tile(tile, payload.size());
    return keep(tile);
  }

  const Tile* random_tile() {
    uint32_t pick = below(20);
    if (pick == 0) return constant_tile();
    if (pick == 1) return reserved_tile(9 + below(7));
    uint32_t width[4];
    if (pick == 2) {
      for (auto& value : width) value = 9 + below(7);
      width[0] = below(9);
      return packed_tile(width, 1 + below(7));
    }
    for (auto& value : width) value = below(9);
    return encoded_tile(width);
  }

  // a failed input stands for a tile whose read returned an error, whatever its code
  void queue(const Tile* tile, uint32_t sector, bool failed = false) {
    Job job;
    job.tile = tile;
    job.kind = failed ? kKindFailed : kind_of(tile->code);
    job.sector = sector;
    job.tag = word() & kTagMask;
    waiting_.push_back(job);
  }

  void queue_all_sectors(const Tile* tile, bool shuffle) {
    uint32_t order[kSectors] = {0, 1, 2, 3};
    if (shuffle) {
      for (int index = kSectors - 1; index > 0; index--) std::swap(order[index], order[below(index + 1)]);
    }
    for (uint32_t sector : order) queue(tile, sector);
  }

  // clocking

  void reset(int clocks) {
    for (auto& job : in_flight_) job.first_valid = 0;
    waiting_.insert(waiting_.begin(), in_flight_.begin(), in_flight_.end());
    in_flight_.clear();
    if (offering_) waiting_.push_front(offer_);
    offering_ = false;
    stalled_ = false;
    for (int clock = 0; clock < clocks; clock++) {
      Vdut* dut = bench.dut();
      dut->rst_n = 0;
      dut->s_valid = chance(0.5);
      dut->m_ready = chance(0.5);
      bench.settle();
      if (clock > 0 && (dut->s_ready || dut->m_valid)) {
        fail("s_ready or m_valid high while rst_n is low (Clocking and reset)");
      }
      if (!bench.tick()) fail("a bound checker assertion failed");
    }
    bench.dut()->rst_n = 1;
    taken_since_reset_ = false;
    resets_++;
  }

  // offers the next sector in the first clock after a reset
  void offer_now() { force_offer_ = true; }

  void step() {
    Vdut* dut = bench.dut();
    uint64_t now = bench.cycle();
    dut->rst_n = 1;

    if (!offering_ && !waiting_.empty() && (force_offer_ || chance(valid_rate))) {
      offer_ = waiting_.front();
      waiting_.pop_front();
      offering_ = true;
      present(offer_);
    } else if (!offering_) {
      scramble_inputs();
    }
    force_offer_ = false;
    dut->s_valid = offering_;
    dut->m_ready = chance(ready_rate);
    bench.settle();

    // output stage
    if (stalled_) {
      if (!dut->m_valid) {
        fail("m_valid dropped before the sector was taken (Handshake rules)");
      } else if (!same_output()) {
        fail("m_data, m_error or m_tag changed while m_valid waited for m_ready (Handshake rules)");
      }
    }
    if (dut->m_valid) {
      if (in_flight_.empty()) {
        fail("m_valid with no sector in flight");
      } else if (in_flight_.front().first_valid == 0) {
        Job& head = in_flight_.front();
        head.first_valid = now;
        uint64_t latency = now - head.accepted;
        worst_latency_ = std::max(worst_latency_, latency);
        if (check_latency && latency > kLatencyBound) {
          fail(text("%s sector %u: output first valid %llu clocks after the input was taken, expected at most 3 "
                    "(Fill decompressor)",
                    kind_name(head.kind), head.sector, static_cast<unsigned long long>(latency)));
        }
      }
    }
    bool taken_out = dut->m_valid && dut->m_ready;
    stalled_ = dut->m_valid && !dut->m_ready;
    hold_output();
    if (taken_out && !in_flight_.empty()) {
      compare(in_flight_.front());
      in_flight_.pop_front();
      progress_ = now;
    }

    // input stage
    // ready may rise a clock after reset, so the rate counts from the first sector taken
    if (offering_ && dut->s_ready) {
      offer_.accepted = now;
      in_flight_.push_back(offer_);
      offering_ = false;
      progress_ = now;
      taken_since_reset_ = true;
    } else if (offering_ && check_latency && taken_since_reset_) {
      bubbles_++;
    }

    if (!bench.tick()) fail("a bound checker assertion failed");
    if (busy() && bench.cycle() - progress_ > kWatchdog && !hung_) {
      hung_ = true;
      fail(text("watchdog: no transfer for %llu clocks with %zu sectors in flight",
                static_cast<unsigned long long>(kWatchdog), in_flight_.size()));
    }
  }

  bool busy() const { return offering_ || !waiting_.empty() || !in_flight_.empty(); }

  bool drain(uint64_t limit = 2000000) {
    progress_ = bench.cycle();
    for (uint64_t clock = 0; busy(); clock++) {
      if (hung_ || clock > limit) return false;
      step();
    }
    return true;
  }

  void run(uint64_t clocks) {
    for (uint64_t clock = 0; clock < clocks; clock++) step();
  }

  size_t waiting() const { return waiting_.size(); }

  // locator, driven on its own inputs

  Placement locate(uint32_t kind, uint32_t sector, uint32_t code, uint32_t widths) {
    Location location = drive_locator(bench, kind, sector, code, widths);
    Placement seen;
    seen.error = location.error;
    seen.first_beat = location.first_beat;
    seen.last_beat = location.last_beat;
    return seen;
  }

  // the design's placement against the format, empty when they agree
  std::string judge_locate(uint32_t kind, uint32_t sector, uint32_t code, uint32_t widths, const Placement& seen) {
    Placement expected = place(kind, sector, code, widths);
    if (kind == kKindFailed) return "";
    std::string stimulus =
        text("locate %s sector %u code %u widths %u,%u,%u,%u", kind_name(kind), sector, code, widths & 15,
             (widths >> 4) & 15, (widths >> 8) & 15, (widths >> 12) & 15);
    if (seen.error != expected.error) {
      return text("%s: expected error %d, seen %d (Lossless format)", stimulus.c_str(), expected.error, seen.error);
    }
    if (expected.error || kind == kKindConstant) return "";
    if (expected.beats_known) {
      if (seen.first_beat != expected.first_beat || seen.last_beat != expected.last_beat) {
        return text("%s: expected beats %u to %u, seen %u to %u (Fill decompressor)", stimulus.c_str(),
                    expected.first_beat, expected.last_beat, seen.first_beat, seen.last_beat);
      }
      return "";
    }
    // a sector without residual bits needs only beats that the read returns
    if (seen.last_beat < seen.first_beat || seen.last_beat > seen.first_beat + 2 || seen.last_beat >= code) {
      return text("%s: no residual bits, expected beats within the %u read, seen %u to %u (Fill decompressor)",
                  stimulus.c_str(), code, seen.first_beat, seen.last_beat);
    }
    return "";
  }

 private:
  void scramble_inputs() {
    Vdut* dut = bench.dut();
    dut->s_kind = below(4);
    dut->s_sector = below(4);
    dut->s_code = below(16);
    dut->s_header = (uint64_t(word()) << 32 | word()) & ((uint64_t(1) << 48) - 1);
    dut->s_clear = word();
    for (int index = 0; index < kWindowBeats * kBeatBytes / 4; index++) dut->s_window[index] = word();
    dut->s_tag = word() & kTagMask;
  }

  // the window is placed where the locator says, as the MSHR file would read it
  void present(const Job& job) {
    Vdut* dut = bench.dut();
    const Tile& tile = *job.tile;
    uint32_t code = job.kind == kKindCoded ? tile.code : (job.kind == kKindRaw ? ctc::kCodeRaw : below(16));
    uint64_t header = job.kind == kKindCoded ? tile.header() : (uint64_t(word()) << 32 | word()) & 0xFFFFFFFFFFFFull;
    uint32_t widths = widths_of(header);
    Placement seen = locate(job.kind, job.sector, code, widths);
    std::string verdict = judge_locate(job.kind, job.sector, code, widths, seen);
    if (!verdict.empty()) fail(verdict);

    dut->s_kind = job.kind;
    dut->s_sector = job.sector;
    dut->s_code = code;
    dut->s_header = header;
    dut->s_clear = tile.clear;
    dut->s_tag = job.tag;
    for (int beat = 0; beat < kWindowBeats; beat++) {
      uint32_t source = seen.first_beat + beat;
      for (int index = 0; index < kBeatBytes / 4; index++) {
        uint32_t value = word();
        if (source < uint32_t(kTileBeats)) {
          const uint8_t* bytes = &tile.stream[source * kBeatBytes + 4 * index];
          value = uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 | uint32_t(bytes[2]) << 16 | uint32_t(bytes[3]) << 24;
        }
        dut->s_window[beat * kBeatBytes / 4 + index] = value;
      }
    }
  }

  void hold_output() {
    Vdut* dut = bench.dut();
    for (int index = 0; index < kSectorBytes / 4; index++) held_data_[index] = dut->m_data[index];
    held_error_ = dut->m_error;
    held_tag_ = dut->m_tag;
  }

  bool same_output() {
    Vdut* dut = bench.dut();
    for (int index = 0; index < kSectorBytes / 4; index++) {
      if (held_data_[index] != dut->m_data[index]) return false;
    }
    return held_error_ == bool(dut->m_error) && held_tag_ == dut->m_tag;
  }

  void compare(const Job& job) {
    Vdut* dut = bench.dut();
    const Tile& tile = *job.tile;
    decoded_++;
    std::string stimulus = text("%s tile code %u sector %u widths %u,%u,%u,%u tag 0x%04x", kind_name(job.kind),
                                tile.code, job.sector, tile.widths() & 15, (tile.widths() >> 4) & 15,
                                (tile.widths() >> 8) & 15, (tile.widths() >> 12) & 15, job.tag);
    if (dut->m_tag != job.tag) {
      fail(text("%s: expected m_tag 0x%04x, seen 0x%04x (sectors lost or reordered)", stimulus.c_str(), job.tag,
                uint32_t(dut->m_tag)));
      return;
    }
    if (!tile.decodable || job.kind == kKindFailed) {
      if (!dut->m_error) fail(stimulus + ": expected m_error, seen data (Lossless format)");
      return;
    }
    if (dut->m_error) {
      fail(stimulus + ": expected the decoded sector, seen m_error (Lossless format)");
      return;
    }
    for (int byte = 0; byte < kSectorBytes; byte++) {
      uint8_t seen = uint8_t(field(dut->m_data, 8 * byte, 8));
      uint8_t expected = tile.decoded[job.sector * kSectorBytes + byte];
      if (seen != expected) {
        fail(text("%s: expected byte %d = 0x%02x, seen 0x%02x (Lossless format)", stimulus.c_str(), byte, expected,
                  seen));
        return;
      }
    }
  }

  Failures failures_;
  std::vector<std::unique_ptr<Tile>> tiles_;
  std::deque<Job> waiting_;
  std::deque<Job> in_flight_;
  bool offering_ = false;
  bool force_offer_ = false;
  Job offer_;
  bool stalled_ = false;
  std::array<uint32_t, kSectorBytes / 4> held_data_{};
  bool held_error_ = false;
  uint32_t held_tag_ = 0;
  uint64_t progress_ = 0;
  bool hung_ = false;
  uint64_t decoded_ = 0;
  uint64_t worst_latency_ = 0;
  uint64_t bubbles_ = 0;
  bool taken_since_reset_ = false;
  int resets_ = 0;
};

// tests

void test_locate(DecompBench& bench) {
  uint64_t checked = 0;
  for (uint32_t sector = 0; sector < kSectors; sector++) {
    for (uint32_t code = 1; code <= 7; code++) {
      for (uint32_t widths = 0; widths < 0x10000; widths++) {
        Placement seen = bench.locate(kKindCoded, sector, code, widths);
        std::string verdict = bench.judge_locate(kKindCoded, sector, code, widths, seen);
        if (!verdict.empty()) bench.fail(verdict);
        checked++;
      }
    }
    for (uint32_t kind : {kKindRaw, kKindConstant}) {
      for (uint32_t code = 0; code < 16; code++) {
        uint32_t widths = bench.word() & 0xFFFF;
        std::string verdict = bench.judge_locate(kind, sector, code, widths, bench.locate(kind, sector, code, widths));
        if (!verdict.empty()) bench.fail(verdict);
        checked++;
      }
    }
  }
  std::printf("  %llu placements checked\n", static_cast<unsigned long long>(checked));
}

void test_codes(DecompBench& bench) {
  bench.reset(4);
  bench.valid_rate = 0.9;
  bench.ready_rate = 0.9;
  for (uint32_t code = 0; code < 16; code++) {
    for (int round = 0; round < 8; round++) {
      const Tile* tile;
      if (code == ctc::kCodeConstant) {
        tile = bench.constant_tile();
      } else if (code > ctc::kCodeRaw) {
        tile = bench.reserved_tile(code);
      } else {
        // residual bits per texel that the encoder turns into this code
        uint32_t group = code == ctc::kCodeRaw ? 28 + bench.below(5) : 4 * (code - 1) + bench.below(4);
        uint32_t width[4] = {};
        for (uint32_t bit = 0; bit < group; bit++) {
          uint32_t channel;
          do {
            channel = bench.below(4);
          } while (width[channel] == 8);
          width[channel]++;
        }
        tile = bench.encoded_tile(width);
        if (tile->code != code) {
          bench.fail(text("reference encoder gave code %u for %u bits per texel, stimulus lost its aim", tile->code,
                          group));
        }
      }
      bench.queue_all_sectors(tile, true);
    }
  }
  if (!bench.drain()) bench.fail("sectors still in flight at the end");
}

void test_widths(DecompBench& bench) {
  bench.reset(4);
  bench.valid_rate = 1.0;
  bench.ready_rate = 1.0;
  uint32_t tiles = 0;
  for (uint32_t combination = 0; combination < 9 * 9 * 9 * 9; combination++) {
    uint32_t width[4];
    uint32_t rest = combination;
    for (auto& value : width) {
      value = rest % 9;
      rest /= 9;
    }
    uint8_t narrow[4] = {uint8_t(width[0]), uint8_t(width[1]), uint8_t(width[2]), uint8_t(width[3])};
    size_t size = ctc::coded_size(narrow);
    uint32_t code = std::min<uint32_t>(7, uint32_t((size + kBeatBytes - 1) / kBeatBytes));
    bench.queue_all_sectors(bench.packed_tile(width, code), false);
    tiles++;
    if (bench.waiting() > 256) bench.run(200);
  }
  // one channel above 8 bits
  for (uint32_t channel = 0; channel < 4; channel++) {
    for (uint32_t wide = 9; wide < 16; wide++) {
      for (int round = 0; round < 3; round++) {
        uint32_t width[4];
        for (auto& value : width) value = bench.below(3);
        width[channel] = wide;
        bench.queue_all_sectors(bench.packed_tile(width, 1 + bench.below(7)), false);
        tiles++;
      }
    }
  }
  if (!bench.drain()) bench.fail("sectors still in flight at the end");
  std::printf("  %u tiles\n", tiles);
}

void test_misfit(DecompBench& bench) {
  bench.reset(4);
  bench.valid_rate = 0.8;
  bench.ready_rate = 0.8;
  int cases = 0;
  for (int round = 0; round < 200; round++) {
    uint32_t width[4];
    for (auto& value : width) value = bench.below(9);
    uint8_t narrow[4] = {uint8_t(width[0]), uint8_t(width[1]), uint8_t(width[2]), uint8_t(width[3])};
    uint32_t needed = uint32_t((ctc::coded_size(narrow) + kBeatBytes - 1) / kBeatBytes);
    // every code too small for the payload, and the exact fit
    for (uint32_t code = 1; code <= std::min<uint32_t>(needed, 7); code++) {
      bench.queue_all_sectors(bench.packed_tile(width, code), true);
      cases++;
    }
  }
  if (!bench.drain()) bench.fail("sectors still in flight at the end");
  std::printf("  %d tiles\n", cases);
}

void test_random(DecompBench& bench) {
  bench.reset(4);
  for (int phase = 0; phase < 12; phase++) {
    bench.valid_rate = 0.2 + 0.8 * bench.below(100) / 99.0;
    bench.ready_rate = 0.2 + 0.8 * bench.below(100) / 99.0;
    for (int count = 0; count < 300; count++) {
      const Tile* tile = bench.random_tile();
      if (bench.chance(0.5)) {
        bench.queue_all_sectors(tile, true);
      } else {
        bench.queue(tile, bench.below(kSectors), bench.chance(0.1));
      }
    }
    if (!bench.drain()) bench.fail("sectors still in flight at the end of a phase");
  }
}

void test_latency(DecompBench& bench) {
  bench.reset(4);
  bench.valid_rate = 1.0;
  bench.ready_rate = 1.0;
  bench.check_latency = true;
  for (int count = 0; count < 1500; count++) bench.queue_all_sectors(bench.random_tile(), true);
  uint64_t start = bench.bench.cycle();
  if (!bench.drain()) bench.fail("sectors still in flight at the end");
  uint64_t clocks = bench.bench.cycle() - start;
  std::printf("  %llu sectors in %llu clocks, worst latency %llu clocks, %llu clocks offered and not taken\n",
              static_cast<unsigned long long>(bench.sectors()), static_cast<unsigned long long>(clocks),
              static_cast<unsigned long long>(bench.worst_latency()),
              static_cast<unsigned long long>(bench.bubbles()));
  if (bench.bubbles() > 0) {
    bench.fail(text("with m_ready always high, s_ready was low in %llu clocks with a sector offered, expected one "
                    "sector taken per clock (Fill decompressor)",
                    static_cast<unsigned long long>(bench.bubbles())));
  }
}

void test_reset(DecompBench& bench) {
  bench.reset(4);
  bench.valid_rate = 0.9;
  bench.ready_rate = 0.6;
  for (int round = 0; round < 6; round++) {
    for (int count = 0; count < 60; count++) bench.queue_all_sectors(bench.random_tile(), true);
    bench.run(40 + bench.below(120));
    bench.reset(1 + int(bench.below(4)));
    bench.offer_now();
    if (!bench.drain()) bench.fail("sectors still in flight after a reset");
  }
}

const NamedTest<DecompBench> kTests[] = {
    {"decomp-locate", 1, test_locate},   {"decomp-codes", 2, test_codes},     {"decomp-widths", 3, test_widths},
    {"decomp-misfit", 4, test_misfit},   {"decomp-random", 5, test_random},   {"decomp-latency", 6, test_latency},
    {"decomp-reset", 7, test_reset},
};

}  // namespace

int main(int argc, char** argv) {
  return run_test_list(argc, argv, kTests, [](const DecompBench& bench) {
    std::printf("  %llu clocks, %llu sectors\n", static_cast<unsigned long long>(bench.bench.cycle()),
                static_cast<unsigned long long>(bench.sectors()));
  });
}
