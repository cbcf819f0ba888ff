#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "../common/harness.h"
#include "../common/packets.h"
#include "../model/lossless.h"
#include "../model/results.h"

namespace {

constexpr uint64_t kWatchdog = 400000;
constexpr int kRespSlvErr = 2;
constexpr uint64_t kCompBase = 0x6000000ull;
constexpr uint32_t kClear = 0x5a3c1e0fu;

using wide_port::field;
using wide_port::set_field;
using namespace packet;

uint8_t memory_byte(uint64_t addr) {
  uint64_t x = addr * 0x9e3779b97f4a7c15ull;
  return uint8_t((x >> 29) ^ (x >> 47));
}

struct Read {
  int id;
  uint64_t addr;
  int beats;
  uint64_t due;
};

struct Pending {
  int slot;
  int version;
  uint64_t tile;
  int line;
  int sector;
  bool comp = false;
  uint64_t meta_addr = 0;
  int nibble = 0;
  bool expect_error = false;
  uint32_t clear = 0;
  int tile_index = -1;
};

// a byte range of memory that answers with SLVERR
struct ErrorRange {
  uint64_t first;
  uint64_t last;
};

class SliceSmoke {
 public:
  explicit SliceSmoke(uint32_t seed = 7) : bench_(seed) {}

  void start() {
    Vdut* dut = bench_.dut();
    dut->rst_n = 0;
    dut->enable = 0;
    idle_inputs();
    for (int i = 0; i < 4; ++i) step();
    dut->rst_n = 1;
    while (!dut->init_done && cycle_ < 4096) step();
    check(dut->init_done, "slice init walk ends");
    dut->enable = 1;
  }

  // the error cases alone, each a named test against the list of known failures
  int run_errors(const std::string& known) {
    if (!known.empty() && !verdict_.load(known)) {
      std::printf("FAIL cannot read %s\n", known.c_str());
      return 1;
    }
    start();
    error_status_cases();
    if (failed_) verdict_.record("l2-slice-error-harness", false, std::to_string(failed_) + " checks failed");
    return verdict_.finish();
  }

  // random sectors of compressed tiles of every kind, with commits of the slot, sweep steps and
  // failing reads racing the misses, against the reference decoder
  int run_compressed(const std::string& name, bool sweeps, bool contexts, const std::string& known) {
    if (!known.empty() && !verdict_.load(known)) {
      std::printf("FAIL cannot read %s\n", known.c_str());
      return 1;
    }
    if (contexts) {
      l1_count_ = 8;
      context_count_ = 4;
      quota_ = 8;
    }
    const int burst_size = contexts ? 256 : 64;
    start();
    build_tiles();
    out_of_order_ = true;
    sweeping_ = sweeps;
    const int slot = 6;
    int version = 0;
    uint64_t meta_base = 0x50000000ull;
    for (int burst = 0; burst < 60; ++burst) {
      for (int i = 0; i < burst_size; ++i) {
        int index = int(bench_.below(uint32_t(tiles_.size())));
        const CompTile& tile = tiles_[index];
        uint64_t offset = tile.addr - kCompBase;
        Pending p{slot, version, tile.addr, int(bench_.below(2)), int(bench_.below(2))};
        if (bench_.chance(0.1)) p.version = (version + 255) & 255;
        p.comp = true;
        p.meta_addr = meta_base + (offset >> 9);
        p.nibble = int((offset >> 8) & 1);
        p.clear = kClear;
        p.tile_index = index;
        issue_.push_back(p);
      }
      // a commit lands while the burst is in flight
      for (int wait = int(bench_.below(200)); wait > 0 && !issue_.empty(); --wait) step();
      if (bench_.chance(0.5)) {
        version = (version + 1) & 255;
        commit(slot, version);
      }
      drain();
    }
    char text[160];
    std::snprintf(text, sizeof text, "%d of %d compressed sectors wrong, %d checks failed", comp_wrong_,
                  comp_answered_, failed_);
    std::printf("%s: %d sectors, %d hits, %d misses, %d reads\n", name.c_str(), comp_answered_, hits_, misses_,
                reads_);
    verdict_.record(name, comp_wrong_ == 0 && failed_ == 0 && comp_answered_ == 60 * burst_size, text);
    return verdict_.finish();
  }

  // 512 tiles in one row of a surface: constant, coded, raw, reserved and oversized payloads
  void build_tiles() {
    uint64_t meta_base = 0x50000000ull;
    for (int index = 0; index < 512; ++index) {
      CompTile tile;
      tile.addr = kCompBase + uint64_t(index) * 256;
      uint8_t raw[ctc::kTileBytes];
      uint32_t kind = bench_.below(20);
      uint32_t spread = 1u << bench_.below(6);
      for (int texel = 0; texel < ctc::kTileTexels; ++texel) {
        uint32_t value = 0;
        for (int channel = 0; channel < 4; ++channel) {
          uint32_t byte = kind < 3 ? (kClear >> (8 * channel)) & 255 : (0x40 + 17 * channel + bench_.below(spread)) & 255;
          if (kind >= 15) byte = bench_.below(256);
          value |= byte << (8 * channel);
        }
        std::memcpy(raw + 4 * texel, &value, 4);
      }
      std::vector<uint8_t> payload(ctc::kTileBytes);
      if (kind == 19) {
        // a reserved code
        tile.code = 12;
        for (auto& byte : payload) byte = uint8_t(bench_.below(256));
      } else if (kind == 18) {
        // a payload larger than its code
        ctc::CodedHeader header;
        for (int channel = 0; channel < 4; ++channel) header.width[channel] = 6;
        std::vector<uint8_t> packed = ctc::pack_payload(header, raw, 96);
        tile.code = 3;
        std::copy(packed.begin(), packed.end(), payload.begin());
      } else {
        ctc::EncodedTile encoded = ctc::encode_tile(raw, kClear, uint8_t(bench_.below(256)));
        tile.code = encoded.code;
        std::copy(encoded.payload.begin(), encoded.payload.end(), payload.begin());
      }
      for (int b = 0; b < ctc::kTileBytes; ++b) image_[tile.addr + b] = payload[b];
      tile.error = !ctc::decode_tile(tile.code, payload.data(), ctc::kTileBytes, kClear, tile.decoded);
      if (bench_.chance(0.04)) {
        errors_.push_back({tile.addr, tile.addr + 255});
        tile.may_fail = true;
      }

      uint64_t offset = tile.addr - kCompBase;
      uint64_t meta_addr = meta_base + (offset >> 9);
      uint64_t line = meta_addr & ~31ull;
      auto& bytes = meta_lines_[line];
      if (bytes.empty()) bytes.assign(32, 0);
      int shift = ((offset >> 8) & 1) ? 4 : 0;
      bytes[meta_addr - line] = uint8_t((bytes[meta_addr - line] & ~(15 << shift)) | (tile.code << shift));
      tiles_.push_back(tile);
    }
    // the metadata line of the tiles 128 to 191 answers with SLVERR
    uint64_t failing_line = meta_base + ((128ull * 256) >> 9);
    errors_.push_back({failing_line, failing_line + 31});
    for (int index = 128; index < 192; ++index) tiles_[index].may_fail = true;
  }

  int run() {
    start();

    commit(3, 7);
    // a first pass misses, a second pass over the same sectors hits
    std::vector<Pending> work;
    for (int t = 0; t < 24; ++t)
      for (int line = 0; line < 2; ++line)
        for (int sector = 0; sector < 2; ++sector)
          work.push_back({3, 7, 0x100000ull + uint64_t(t) * 4 * 0x100, line, sector});
    for (int pass = 0; pass < 2; ++pass) {
      for (auto& p : work) issue_.push_back(p);
      drain();
    }
    int sectors = int(work.size());
    check(misses_ == sectors && hits_ == sectors, "first pass misses, second pass hits");

    // after a commit the same sectors miss once more under the new version
    commit(3, 8);
    for (auto& p : work) p.version = 8;
    for (int pass = 0; pass < 2; ++pass) {
      for (auto& p : work) issue_.push_back(p);
      drain();
    }
    check(misses_ == 2 * sectors && hits_ == 2 * sectors, "new version misses once, then hits");
    check(answered_ == 4 * sectors, "every request answered once");
    std::printf("slice smoke: %d hits, %d misses, %d reads\n", hits_, misses_, reads_);
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return failed_ == 0 ? 0 : 1;
  }

 private:
  void check(bool ok, const char* what) {
    if (ok) {
      ++passed_;
    } else {
      ++failed_;
      if (failed_ < 20) std::printf("FAIL cycle %llu: %s\n", (unsigned long long)cycle_, what);
    }
  }

  // a compressed tile whose metadata misses, with its metadata code and the reads that fail
  void error_case(const char* name, int code, bool meta_error, bool tile_error, uint64_t tile, int tile_delay,
                  bool want_read, bool want_meta_read, bool want_decode) {
    uint64_t meta_base = 0x40000000ull;
    uint64_t meta_addr = meta_base + (tile >> 9);
    int nibble = int((tile >> 8) & 1);
    uint64_t meta_line = meta_addr & ~31ull;
    meta_lines_[meta_line] = std::vector<uint8_t>(32, 0x88);
    meta_lines_[meta_line][meta_addr - meta_line] = uint8_t(nibble ? (code << 4) | 8 : (8 << 4) | code);
    errors_.clear();
    if (meta_error) errors_.push_back({meta_line, meta_line + 31});
    if (tile_error) errors_.push_back({tile, tile + 255});
    err_read_ = err_meta_read_ = err_decode_ = 0;
    tile_delay_ = tile_delay;
    for (int line = 0; line < 2; ++line) {
      for (int sector = 0; sector < 2; ++sector) {
        Pending p{5, 0, tile, line, sector};
        p.comp = true;
        p.meta_addr = meta_addr;
        p.nibble = nibble;
        p.expect_error = true;
        issue_.push_back(p);
      }
    }
    drain();
    errors_.clear();
    tile_delay_ = 0;
    bool ok = (err_read_ > 0) == want_read && (err_meta_read_ > 0) == want_meta_read && (err_decode_ > 0) == want_decode;
    char text[200];
    std::snprintf(text, sizeof text, "READ %s, META_READ %s, DECODE %s expected; pulses seen %d, %d, %d",
                  want_read ? "set" : "clear", want_meta_read ? "set" : "clear", want_decode ? "set" : "clear",
                  err_read_, err_meta_read_, err_decode_);
    verdict_.record(name, ok, text);
  }

  // every failing read sets its own ERR_STATUS bit, whatever failed the tile first
  void error_status_cases() {
    error_case("l2-slice-read-error", 8, false, true, 0x2000000ull, 0, true, false, false);
    error_case("l2-slice-read-after-meta-error", 8, true, true, 0x2010000ull, 0, true, true, false);
    error_case("l2-slice-read-after-decode-error", 12, false, true, 0x2020000ull, 80, true, false, true);
  }

  void idle_inputs() {
    Vdut* dut = bench_.dut();
    dut->sweep_valid = 0;
    dut->sweep_index = 0;
    dut->cfg_part_mode = 0;
    dut->cfg_stereo_a = 0;
    dut->cfg_stereo_b = 0;
    uint32_t weights = 0;
    uint64_t quotas = 0;
    for (int c = 0; c < 8; ++c) {
      weights |= 1u << (4 * c);
      quotas |= uint64_t(64) << (7 * c);
      set_field(dut->cfg_way_mask, c * 16, 16, 0xffff);
      set_field(dut->cfg_tb_rate, c * 9, 9, 256);
      set_field(dut->cfg_tb_depth, c * 16, 16, 1024);
      set_field(dut->cfg_xlate_base, c * 28, 28, 0);
    }
    dut->cfg_xlate_enable = 0;
    dut->xlate_inval_valid = 0;
    dut->xlate_inval_mask = 0;
    dut->cfg_weight = weights;
    dut->cfg_quota = quotas;
    if (quota_ != 64) {
      uint64_t limited = 0;
      for (int c = 0; c < 8; ++c) limited |= uint64_t(quota_) << (7 * c);
      dut->cfg_quota = limited;
    }
    dut->cfg_floor = 0;
    dut->cfg_beat_cap = 256;
    dut->bcast_valid = 0;
    dut->s_req_valid = 0;
    dut->m_fill_ready = 1;
    dut->m_axi_arready = 1;
    dut->m_axi_rvalid = 0;
  }

  void commit(int slot, int version) {
    Vdut* dut = bench_.dut();
    dut->bcast_valid = 1;
    dut->bcast_slot = slot;
    for (int i = 0; i < 4; ++i) dut->bcast_desc[i] = 0;
    pack(dut->bcast_desc, kDescEnable, 1);
    pack(dut->bcast_desc, kDescVersion, version);
    step();
    dut->bcast_valid = 0;
    for (int i = 0; i < 4; ++i) step();
  }

  void drain() {
    uint64_t start = cycle_;
    while ((!issue_.empty() || !waiting_.empty() || !reads_open_.empty()) && cycle_ - start < 100000) step();
    check(issue_.empty() && waiting_.empty(), "slice drains");
  }

  void step() {
    Vdut* dut = bench_.dut();
    // a request is named by its L1 and miss ID, and a new one is held back while its context is
    // blocked, as the crossbar does
    uint32_t miss_id = (next_id_ % 32) | ((next_id_ / 32) % l1_count_) << 5;
    uint32_t offer_ctx = (miss_id >> 5) % context_count_;
    bench_.settle();
    bool offer = !issue_.empty() && waiting_.count(miss_id) == 0 &&
                 (offered_ || !((dut->ctx_blocked >> offer_ctx) & 1));
    offered_ = offer;
    dut->s_req_valid = offer;
    if (offer) {
      const Pending& p = issue_.front();
      for (int i = 0; i < 5; ++i) dut->s_req_data[i] = 0;
      pack(dut->s_req_data, kReqL1, miss_id >> 5);
      pack(dut->s_req_data, kReqMissId, miss_id & 31);
      pack(dut->s_req_data, kReqCtx, offer_ctx);
      pack(dut->s_req_data, kReqSlot, p.slot);
      pack(dut->s_req_data, kReqVersion, p.version);
      pack(dut->s_req_data, kReqTile, p.tile >> 8);
      pack(dut->s_req_data, kReqLine, p.line);
      pack(dut->s_req_data, kReqSector, p.sector);
      pack(dut->s_req_data, kReqComp, p.comp);
      pack(dut->s_req_data, kReqMetaAddr, p.meta_addr);
      pack(dut->s_req_data, kReqMetaNibble, p.nibble);
      pack(dut->s_req_data, kReqClear, p.clear);
    }
    dut->m_fill_ready = bench_.chance(0.7);
    if (sweeping_) {
      if (!sweep_offered_ && bench_.chance(0.2)) {
        sweep_offered_ = true;
        sweep_index_ = bench_.below(2048);
      }
      dut->sweep_valid = sweep_offered_;
      dut->sweep_index = sweep_index_;
    }

    // memory: one beat per clock, from the oldest due read or, out of order, from any due read
    // that no older read of its ID is ahead of
    dut->m_axi_rvalid = 0;
    int chosen = -1;
    int eligible = 0;
    for (size_t i = 0; i < reads_open_.size() && (chosen < 0 || out_of_order_); ++i) {
      const Read& r = reads_open_[i];
      bool older_same_id = false;
      for (size_t j = 0; j < i && !older_same_id; ++j) older_same_id = reads_open_[j].id == r.id;
      if (r.due > cycle_ || older_same_id) continue;
      if (!out_of_order_ && i > 0) break;
      ++eligible;
      if (!out_of_order_ || bench_.below(uint32_t(eligible)) == 0) chosen = int(i);
    }
    if (chosen >= 0) {
      const Read& r = reads_open_[chosen];
      dut->m_axi_rvalid = 1;
      dut->m_axi_rid = r.id;
      dut->m_axi_rresp = failing(r.addr) ? kRespSlvErr : 0;
      dut->m_axi_rlast = r.beats == 1;
      for (int b = 0; b < 32; ++b) set_field(dut->m_axi_rdata, 8 * b, 8, read_byte(r.addr + b));
    }
    bench_.settle();

    // outputs are undefined until the first reset edge
    bool running = dut->rst_n;
    if (sweeping_ && sweep_offered_ && dut->sweep_ready) sweep_offered_ = false;
    bool req_take = offer && dut->s_req_ready;
    if (running && dut->m_axi_arvalid && dut->m_axi_arready) {
      int beats = int(dut->m_axi_arlen) + 1;
      uint64_t delay = beats == 8 ? uint64_t(tile_delay_) : 0;
      reads_open_.push_back({int(dut->m_axi_arid), uint64_t(dut->m_axi_araddr), beats,
                             cycle_ + 100 + bench_.below(60) + delay});
      ++reads_;
    }
    if (dut->m_axi_rvalid && dut->m_axi_rready) {
      Read& r = reads_open_[chosen];
      r.addr += 32;
      if (--r.beats == 0) reads_open_.erase(reads_open_.begin() + chosen);
    }
    if (running && dut->m_fill_valid && dut->m_fill_ready) {
      int id = int(unpack(dut->m_fill_data, kFillMissId) | unpack(dut->m_fill_data, kFillL1) << 5);
      auto it = waiting_.find(id);
      if (it == waiting_.end()) {
        check(false, "fill without a request");
      } else {
        const Pending& p = it->second;
        uint64_t base = p.tile + p.line * 128 + p.sector * 64;
        if (p.tile_index >= 0) {
          const CompTile& tile = tiles_[p.tile_index];
          bool failed = unpack(dut->m_fill_data, kFillError);
          bool ok = failed ? tile.error || tile.may_fail : !tile.error;
          int offset = p.line * 128 + p.sector * 64;
          for (int b = 0; b < 64 && ok && !failed; ++b) {
            ok = field(dut->m_fill_data, kFillDataLsb + 8 * b, 8) == tile.decoded[offset + b];
          }
          if (!ok) ++comp_wrong_;
          ++comp_answered_;
        } else if (p.expect_error) {
          check(unpack(dut->m_fill_data, kFillError) == 1, "fill of a failed tile carries an error");
        } else {
          bool ok = unpack(dut->m_fill_data, kFillError) == 0;
          for (int b = 0; b < 64 && ok; ++b) ok = field(dut->m_fill_data, kFillDataLsb + 8 * b, 8) == memory_byte(base + b);
          check(ok, "fill data equals memory");
        }
        waiting_.erase(it);
        ++answered_;
      }
    }
    hits_ += dut->stat_hit;
    misses_ += dut->stat_miss;
    err_read_ += dut->err_read;
    err_meta_read_ += dut->err_meta_read;
    err_decode_ += dut->err_decode;

    if (!bench_.tick()) check(false, "bound checker assertions");
    ++cycle_;
    if (req_take) {
      offered_ = false;
      waiting_[miss_id] = issue_.front();
      issue_.pop_front();
      ++next_id_;
    }
    if (cycle_ > kWatchdog) {
      std::printf("FAIL watchdog\n%d passed, %d failed\n", passed_, failed_ + 1);
      std::exit(1);
    }
  }

  Bench bench_;
  ctc::Verdict verdict_;
  uint64_t cycle_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  int hits_ = 0;
  int misses_ = 0;
  int reads_ = 0;
  int answered_ = 0;
  uint32_t next_id_ = 0;
  std::deque<Pending> issue_;
  std::map<int, Pending> waiting_;
  std::deque<Read> reads_open_;
  std::map<uint64_t, std::vector<uint8_t>> meta_lines_;
  std::vector<ErrorRange> errors_;
  int err_read_ = 0;
  int err_meta_read_ = 0;
  int err_decode_ = 0;
  int tile_delay_ = 0;

  // a compressed tile: its metadata code, its bytes in memory and the sector data expected
  struct CompTile {
    uint64_t addr = 0;
    uint8_t code = 0;
    bool error = false;
    bool may_fail = false;
    uint8_t decoded[ctc::kTileBytes] = {};
  };

  std::vector<CompTile> tiles_;
  std::map<uint64_t, uint8_t> image_;
  bool out_of_order_ = false;
  bool sweeping_ = false;
  bool offered_ = false;
  uint32_t l1_count_ = 1;
  uint32_t context_count_ = 1;
  uint32_t quota_ = 64;
  bool sweep_offered_ = false;
  uint32_t sweep_index_ = 0;
  int comp_wrong_ = 0;
  int comp_answered_ = 0;

  uint8_t read_byte(uint64_t addr) const {
    uint64_t line = addr & ~31ull;
    auto meta = meta_lines_.find(line);
    if (meta != meta_lines_.end()) return meta->second[addr - line];
    auto byte = image_.find(addr);
    return byte != image_.end() ? byte->second : memory_byte(addr);
  }

  bool failing(uint64_t addr) const {
    for (const ErrorRange& range : errors_) {
      if (addr >= range.first && addr <= range.last) return true;
    }
    return false;
  }
};

}  // namespace

int main(int argc, char** argv) {
  bool errors = false;
  bool compressed = false;
  std::string known;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--errors") {
      errors = true;
    } else if (arg == "--compressed") {
      compressed = true;
    } else if (arg == "--known" && i + 1 < argc) {
      known = argv[++i];
    }
  }
  if (compressed) {
    // Each run builds its own model only when the previous one is gone, because assertion
    // failures are counted in the simulation context created last.
    int plain = 0;
    int with_sweeps = 0;
    int with_contexts = 0;
    {
      SliceSmoke smoke(7);
      plain = smoke.run_compressed("l2-slice-compressed-random", false, false, known);
    }
    {
      // a sweep step is held while the tag pipeline and the metadata cache take installs in
      // alternate clocks
      SliceSmoke smoke(5);
      with_sweeps = smoke.run_compressed("l2-slice-compressed-sweeps", true, false, known);
    }
    {
      // eight L1s and four contexts with a quota of 8, so misses wait in the retry store
      SliceSmoke smoke(1);
      with_contexts = smoke.run_compressed("l2-slice-compressed-contexts", false, true, known);
    }
    std::printf("compressed runs: plain %s, with sweeps %s, with contexts %s\n", plain ? "failed" : "as listed",
                with_sweeps ? "failed" : "as listed", with_contexts ? "failed" : "as listed");
    return plain | with_sweeps | with_contexts;
  }
  SliceSmoke smoke;
  return errors ? smoke.run_errors(known) : smoke.run();
}
