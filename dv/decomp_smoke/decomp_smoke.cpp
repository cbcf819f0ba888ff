#include <algorithm>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "harness.h"
#include "locator.h"
#include "lossless.h"
#include "tile_format.h"

using namespace tile_format;

static const int kSectors = 4;
static const int kSectorBytes = 64;
static const int kBeatBytes = 32;
static const int kWindowBeats = 3;
static const int kWindowBytes = kWindowBeats * kBeatBytes;
static const int kLatency = 3;

struct Tile {
  std::string name;
  uint8_t code = 0;
  std::vector<uint8_t> payload;
  uint32_t clear = 0;
  bool read_error = false;
};

struct Request {
  std::string name;
  int kind = kKindFailed;
  int sector = 0;
  int code = 0;
  uint64_t header = 0;
  uint32_t clear = 0;
  uint8_t window[kWindowBytes] = {};
  bool error = false;
  uint8_t data[kSectorBytes] = {};
};

struct Located {
  int first_beat = 0;
  int last_beat = 0;
  bool error = false;
};

static int kind_of(const Tile& tile) { return tile.read_error ? kKindFailed : kind_of(tile.code); }

// the model's verdict on a coded tile with this header and code
static bool model_decodes(uint8_t code, uint16_t widths) {
  ctc::CodedHeader header;
  for (int channel = 0; channel < 4; channel++) header.width[channel] = (widths >> (4 * channel)) & 15;
  uint8_t raw[ctc::kTileBytes] = {};
  size_t bytes = size_t(code) * kBeatBytes;
  std::vector<uint8_t> payload = ctc::pack_payload(header, raw, bytes);
  uint8_t out[ctc::kTileBytes];
  return ctc::decode_tile(code, payload.data(), payload.size(), 0, out);
}

// beat positions from the stream layout: the sector starts at bit 48 + 16*s*W and ends before 48 + 16*(s+1)*W
static Located expected_location(int kind, int sector, bool decodes, uint16_t widths) {
  Located located;
  if (kind == kKindRaw) {
    Beats beats = raw_sector_beats(sector);
    located.first_beat = beats.first;
    located.last_beat = beats.last;
  } else if (kind == kKindCoded) {
    located.error = !decodes;
    if (decodes) {
      Beats beats = coded_sector_beats(sector, width_sum(widths));
      located.first_beat = beats.first;
      located.last_beat = std::max(beats.last, beats.first);
    }
  }
  return located;
}

class DecompBench {
 public:
  explicit DecompBench(uint32_t seed) : bench_(seed) {}

  Bench& bench() { return bench_; }
  int assertion_failures() const { return assertion_failures_; }

  void reset(int clocks) {
    Vdut* dut = bench_.dut();
    dut->rst_n = 0;
    dut->s_valid = 0;
    dut->m_ready = 0;
    for (int clock = 0; clock < clocks; clock++) step();
    dut->rst_n = 1;
    step();
    pending_.clear();
    offer_ = -1;
  }

  // a failed run leaves sectors inside, so the next run starts from reset
  bool recover(bool ok) {
    if (!ok) reset(2);
    return ok;
  }

  Located locate(int kind, int sector, int code, uint16_t widths) {
    Location location = drive_locator(bench_, kind, sector, code, widths);
    Located located;
    located.first_beat = location.first_beat;
    located.last_beat = location.last_beat;
    located.error = location.error;
    return located;
  }

  // Streams the requests through with random input gaps and output stalls and checks every output in order.
  bool stream(const std::vector<Request>& requests, double gap, double stall, std::string& detail) {
    size_t next = 0;
    size_t done = 0;
    uint64_t idle = 0;
    Vdut* dut = bench_.dut();
    while (done < requests.size()) {
      if (offer_ < 0 && next < requests.size() && !bench_.chance(gap)) offer_ = static_cast<int>(next++);
      drive(offer_ >= 0 ? &requests[offer_] : nullptr);
      dut->m_ready = !bench_.chance(stall);
      bench_.settle();

      bool s_fire = dut->s_valid && dut->s_ready;
      bool m_fire = dut->m_valid && dut->m_ready;
      if (m_fire) {
        if (!check_output(requests, detail)) return false;
        done++;
      }
      step();
      if (s_fire) {
        pending_.push_back(offer_);
        offer_ = -1;
      }
      idle = (s_fire || m_fire) ? 0 : idle + 1;
      if (idle > 100) {
        detail = "no progress for 100 clocks";
        return false;
      }
    }
    return true;
  }

  // Offers the requests back to back with the output always ready and checks one per clock and the latency.
  bool back_to_back(const std::vector<Request>& requests, std::string& detail) {
    Vdut* dut = bench_.dut();
    std::deque<uint64_t> entered;
    size_t next = 0;
    size_t done = 0;
    uint64_t first = 0;
    uint64_t last = 0;
    while (done < requests.size()) {
      if (offer_ < 0 && next < requests.size()) offer_ = static_cast<int>(next++);
      drive(offer_ >= 0 ? &requests[offer_] : nullptr);
      dut->m_ready = 1;
      bench_.settle();
      if (dut->s_valid && !dut->s_ready) {
        detail = "input refused at clock " + std::to_string(bench_.cycle()) + " with the output ready";
        return false;
      }
      bool s_fire = dut->s_valid && dut->s_ready;
      if (dut->m_valid) {
        if (!check_output(requests, detail)) return false;
        uint64_t latency = bench_.cycle() - entered.front();
        entered.pop_front();
        if (latency != kLatency) {
          detail = "latency " + std::to_string(latency) + " clocks";
          return false;
        }
        if (done == 0) first = bench_.cycle();
        last = bench_.cycle();
        done++;
      }
      if (s_fire) entered.push_back(bench_.cycle());
      step();
      if (s_fire) {
        pending_.push_back(offer_);
        offer_ = -1;
      }
      if (bench_.cycle() > 10 * requests.size() + 100) {
        detail = "timed out";
        return false;
      }
    }
    uint64_t span = last - first + 1;
    std::printf("back to back: %zu sectors in %llu clocks, latency %d\n", requests.size(),
                static_cast<unsigned long long>(span), kLatency);
    if (span != requests.size()) {
      detail = std::to_string(requests.size()) + " sectors took " + std::to_string(span) + " clocks";
      return false;
    }
    return true;
  }

  // Holds reset for two clocks in the middle of a stream, then offers a request in the first clock after it.
  bool reset_in_traffic(const std::vector<Request>& requests, std::string& detail) {
    Vdut* dut = bench_.dut();
    for (int clock = 0; clock < 12; clock++) {
      if (offer_ < 0) offer_ = static_cast<int>(bench_.below(static_cast<uint32_t>(requests.size())));
      drive(&requests[offer_]);
      dut->m_ready = bench_.chance(0.3);
      bench_.settle();
      if (dut->m_valid && dut->m_ready) {
        if (!check_output(requests, detail)) return false;
      }
      bool s_fire = dut->s_valid && dut->s_ready;
      step();
      if (s_fire) {
        pending_.push_back(offer_);
        offer_ = -1;
      }
    }
    dut->rst_n = 0;
    for (int clock = 0; clock < 2; clock++) {
      drive(&requests[0]);
      dut->m_ready = 1;
      step();
      bench_.settle();
      if (dut->s_ready || dut->m_valid) {
        detail = "ready or valid high in reset";
        return false;
      }
    }
    dut->rst_n = 1;
    pending_.clear();
    offer_ = -1;
    std::vector<Request> after(requests.begin(), requests.begin() + std::min<size_t>(4, requests.size()));
    return stream(after, 0.0, 0.0, detail);
  }

 private:
  void step() {
    if (!bench_.tick()) assertion_failures_++;
  }

  void drive(const Request* request) {
    Vdut* dut = bench_.dut();
    if (request == nullptr) {
      // payload is random while valid is low
      dut->s_valid = 0;
      dut->s_kind = bench_.below(4);
      dut->s_sector = bench_.below(4);
      dut->s_code = bench_.below(16);
      dut->s_header = (uint64_t(bench_.word()) << 32 | bench_.word()) & ((uint64_t(1) << 48) - 1);
      dut->s_clear = bench_.word();
      for (int word = 0; word < kWindowBytes / 4; word++) dut->s_window[word] = bench_.word();
      dut->s_tag = bench_.below(1u << 16);
      return;
    }
    dut->s_valid = 1;
    dut->s_kind = request->kind;
    dut->s_sector = request->sector;
    dut->s_code = request->code;
    dut->s_header = request->header;
    dut->s_clear = request->clear;
    for (int word = 0; word < kWindowBytes / 4; word++) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; byte++) value |= uint32_t(request->window[4 * word + byte]) << (8 * byte);
      dut->s_window[word] = value;
    }
    dut->s_tag = static_cast<uint16_t>(offer_);
  }

  bool check_output(const std::vector<Request>& requests, std::string& detail) {
    Vdut* dut = bench_.dut();
    if (pending_.empty()) {
      detail = "output without an input";
      return false;
    }
    int index = pending_.front();
    pending_.pop_front();
    const Request& request = requests[index];
    if (dut->m_tag != static_cast<uint16_t>(index)) {
      detail = request.name + ": tag " + std::to_string(dut->m_tag) + " out of order";
      return false;
    }
    if (dut->m_error != request.error) {
      detail = request.name + ": error " + std::to_string(dut->m_error) + " expected " + std::to_string(request.error);
      return false;
    }
    if (request.error) return true;
    for (int byte = 0; byte < kSectorBytes; byte++) {
      uint8_t value = static_cast<uint8_t>(dut->m_data[byte / 4] >> (8 * (byte % 4)));
      if (value != request.data[byte]) {
        char text[96];
        std::snprintf(text, sizeof text, ": byte %d is 0x%02x, expected 0x%02x", byte, value, request.data[byte]);
        detail = request.name + text;
        return false;
      }
    }
    return true;
  }

  Bench bench_;
  std::deque<int> pending_;
  int offer_ = -1;
  int assertion_failures_ = 0;
};

// texels whose channels span exactly the given widths above a random base
static void make_texels(Bench& bench, const int widths[4], uint8_t raw[ctc::kTileBytes]) {
  for (int channel = 0; channel < 4; channel++) {
    int span = (1 << widths[channel]) - 1;
    int base = static_cast<int>(bench.below(static_cast<uint32_t>(256 - span)));
    for (int texel = 0; texel < ctc::kTileTexels; texel++) {
      int value = base + static_cast<int>(bench.below(static_cast<uint32_t>(span + 1)));
      if (texel == 5) value = base;
      if (texel == 40) value = base + span;
      raw[4 * texel + channel] = static_cast<uint8_t>(value);
    }
  }
}

static Tile encoded_tile(Bench& bench, const std::string& name, const int widths[4]) {
  uint8_t raw[ctc::kTileBytes];
  make_texels(bench, widths, raw);
  Tile tile;
  tile.name = name;
  tile.clear = bench.word();
  ctc::EncodedTile encoded = ctc::encode_tile(raw, tile.clear, static_cast<uint8_t>(bench.word()));
  tile.code = encoded.code;
  tile.payload = encoded.payload;
  return tile;
}

static std::vector<Request> sectors_of(Bench& bench, const Tile& tile) {
  std::vector<Request> requests;
  uint8_t decoded[ctc::kTileBytes] = {};
  bool decodes = !tile.read_error &&
                 ctc::decode_tile(tile.code, tile.payload.data(), tile.payload.size(), tile.clear, decoded);
  uint64_t header = header_of(tile.payload.data(), tile.payload.size());
  uint16_t widths = static_cast<uint16_t>(widths_of(header));
  int kind = kind_of(tile);
  for (int sector = 0; sector < kSectors; sector++) {
    Request request;
    request.name = tile.name + " sector " + std::to_string(sector);
    request.kind = kind;
    request.sector = sector;
    request.code = tile.code;
    request.header = header;
    request.clear = tile.clear;
    request.error = !decodes;
    if (decodes) std::memcpy(request.data, decoded + kSectorBytes * sector, kSectorBytes);
    Located located = expected_location(kind, sector, decodes, widths);
    for (int byte = 0; byte < kWindowBytes; byte++) {
      size_t position = size_t(located.first_beat) * kBeatBytes + size_t(byte);
      request.window[byte] =
          position < tile.payload.size() ? tile.payload[position] : static_cast<uint8_t>(bench.word());
    }
    requests.push_back(request);
  }
  return requests;
}

static void append(std::vector<Request>& to, const std::vector<Request>& from) {
  to.insert(to.end(), from.begin(), from.end());
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  DecompBench decomp(0x5eed0008u);
  Bench& bench = decomp.bench();
  std::string detail;

  // locate against the stream layout and the model's decode verdict
  {
    bool ok = true;
    long checked = 0;
    for (int code = 1; code <= 7 && ok; code++) {
      for (uint32_t widths = 0; widths < 0x10000 && ok; widths++) {
        bool small = true;
        for (int channel = 0; channel < 4; channel++) small = small && ((widths >> (4 * channel)) & 15) <= 10;
        if (!small) continue;
        bool decodes = model_decodes(static_cast<uint8_t>(code), static_cast<uint16_t>(widths));
        for (int sector = 0; sector < kSectors && ok; sector++) {
          Located want = expected_location(kKindCoded, sector, decodes, static_cast<uint16_t>(widths));
          Located got = decomp.locate(kKindCoded, sector, code, static_cast<uint16_t>(widths));
          checked++;
          if (got.first_beat != want.first_beat || got.last_beat != want.last_beat || got.error != want.error) {
            char text[160];
            std::snprintf(text, sizeof text, "code %d widths 0x%04x sector %d: beats %d..%d error %d, expected %d..%d %d",
                          code, widths, sector, got.first_beat, got.last_beat, got.error, want.first_beat,
                          want.last_beat, want.error);
            detail = text;
            ok = false;
          } else if (decodes && (want.last_beat > code - 1 || want.last_beat > want.first_beat + 2 ||
                                 want.last_beat > 2 * sector + 1)) {
            detail = "a decodable sector ends outside its window, its code or its raw bytes";
            ok = false;
          }
        }
      }
    }
    for (int kind : {kKindRaw, kKindConstant, kKindFailed}) {
      for (int sector = 0; sector < kSectors && ok; sector++) {
        uint16_t widths = static_cast<uint16_t>(bench.word());
        int code = static_cast<int>(bench.below(16));
        Located want = expected_location(kind, sector, false, widths);
        Located got = decomp.locate(kind, sector, code, widths);
        checked++;
        if (got.first_beat != want.first_beat || got.last_beat != want.last_beat || got.error) {
          detail = "kind " + std::to_string(kind) + " sector " + std::to_string(sector) + " located wrongly";
          ok = false;
        }
      }
    }
    std::printf("locate: %ld combinations\n", checked);
    tally.record("locate every width up to 10 and code 1 to 7", ok, detail);
  }

  decomp.reset(3);

  // tiles of each kind
  std::vector<Request> raw_requests;
  std::vector<Request> coded_requests;
  std::vector<Request> constant_requests;
  std::vector<Request> error_requests;
  int codes_seen[16] = {};

  for (int index = 0; index < 6; index++) {
    int widths[4] = {8, 8, 8, 4};
    if (index > 0) {
      for (int channel = 0; channel < 4; channel++) widths[channel] = 6 + static_cast<int>(bench.below(3));
      widths[bench.below(4)] = 8;
      widths[bench.below(4)] = 8;
    }
    Tile tile = encoded_tile(bench, "raw tile " + std::to_string(index), widths);
    codes_seen[tile.code]++;
    append(raw_requests, sectors_of(bench, tile));
  }

  for (int group = 0; group <= 27; group++) {
    for (int copy = 0; copy < 2; copy++) {
      int widths[4] = {0, 0, 0, 0};
      for (int left = group; left > 0;) {
        int channel = static_cast<int>(bench.below(4));
        if (widths[channel] < 8) {
          widths[channel]++;
          left--;
        }
      }
      Tile tile = encoded_tile(bench, "coded W=" + std::to_string(group) + " copy " + std::to_string(copy), widths);
      codes_seen[tile.code]++;
      append(coded_requests, sectors_of(bench, tile));
    }
  }
  {
    int widths[4] = {8, 8, 8, 3};
    Tile tile = encoded_tile(bench, "coded 8,8,8,3", widths);
    codes_seen[tile.code]++;
    append(coded_requests, sectors_of(bench, tile));
  }

  for (int index = 0; index < 3; index++) {
    Tile tile;
    tile.name = "constant tile " + std::to_string(index);
    tile.clear = bench.word();
    uint8_t raw[ctc::kTileBytes];
    for (int byte = 0; byte < ctc::kTileBytes; byte++) raw[byte] = static_cast<uint8_t>(tile.clear >> (8 * (byte % 4)));
    ctc::EncodedTile encoded = ctc::encode_tile(raw, tile.clear);
    tile.code = encoded.code;
    tile.payload = encoded.payload;
    codes_seen[tile.code]++;
    append(constant_requests, sectors_of(bench, tile));
  }

  // decode errors: a width above 8, a payload longer than its code, a reserved code and a read error
  {
    ctc::CodedHeader header;
    header.width[0] = 9;
    header.width[1] = 2;
    header.width[2] = 3;
    header.width[3] = 1;
    uint8_t raw[ctc::kTileBytes];
    int widths[4] = {8, 2, 3, 1};
    make_texels(bench, widths, raw);
    Tile tile;
    tile.name = "width 9";
    tile.code = 7;
    tile.payload = ctc::pack_payload(header, raw, 7 * kBeatBytes);
    append(error_requests, sectors_of(bench, tile));

    const int splits[3][4] = {{1, 1, 1, 1}, {3, 3, 3, 3}, {7, 7, 7, 6}};
    for (const auto& split : splits) {
      Tile longer = encoded_tile(bench, "payload over code W=" + std::to_string(width_sum(
          static_cast<uint16_t>(split[0] | split[1] << 4 | split[2] << 8 | split[3] << 12))), split);
      longer.code = static_cast<uint8_t>(longer.code - 1);
      append(error_requests, sectors_of(bench, longer));
    }

    int some[4] = {3, 1, 4, 1};
    Tile reserved = encoded_tile(bench, "reserved code", some);
    reserved.code = 12;
    append(error_requests, sectors_of(bench, reserved));

    Tile failed = encoded_tile(bench, "read error", some);
    failed.read_error = true;
    append(error_requests, sectors_of(bench, failed));
  }

  bool all_codes = codes_seen[0] > 0 && codes_seen[8] > 0;
  for (int code = 1; code <= 7; code++) all_codes = all_codes && codes_seen[code] > 0;
  for (const Request& request : raw_requests) all_codes = all_codes && request.code == ctc::kCodeRaw;
  tally.record("tiles of codes 0 to 8 generated", all_codes, "a code between 0 and 8 was not produced");

  tally.record("raw sectors", decomp.recover(decomp.stream(raw_requests, 0.2, 0.3, detail)), detail);
  tally.record("coded sectors", decomp.recover(decomp.stream(coded_requests, 0.2, 0.3, detail)), detail);
  tally.record("constant sectors", decomp.recover(decomp.stream(constant_requests, 0.2, 0.3, detail)), detail);
  tally.record("decode errors", decomp.recover(decomp.stream(error_requests, 0.2, 0.3, detail)), detail);

  std::vector<Request> mixed;
  append(mixed, raw_requests);
  append(mixed, coded_requests);
  append(mixed, constant_requests);
  append(mixed, error_requests);
  std::printf("mixed stream: %zu sectors\n", mixed.size());

  std::vector<Request> shuffled = mixed;
  for (size_t index = shuffled.size(); index > 1; index--) {
    std::swap(shuffled[index - 1], shuffled[bench.below(static_cast<uint32_t>(index))]);
  }
  tally.record("mixed stream, heavy output stalls", decomp.recover(decomp.stream(shuffled, 0.1, 0.6, detail)), detail);
  tally.record("mixed stream, back to back", decomp.recover(decomp.back_to_back(shuffled, detail)), detail);
  tally.record("reset in traffic, then a request in the first clock", decomp.reset_in_traffic(shuffled, detail),
               detail);
  tally.record("bound checker", decomp.assertion_failures() == 0,
               std::to_string(decomp.assertion_failures()) + " clocks with assertion failures");
  return tally.finish();
}
