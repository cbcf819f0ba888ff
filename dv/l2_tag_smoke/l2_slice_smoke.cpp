#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "../common/harness.h"
#include "../model/results.h"

namespace {

constexpr uint64_t kWatchdog = 400000;
constexpr int kReqTile = 62, kReqLine = 94, kReqSector = 95;
constexpr int kReqComp = 29, kReqMetaAddr = 96, kReqMetaNibble = 136;
constexpr int kRespSlvErr = 2;
constexpr int kDescVersion = 111;

template <typename W>
void put_bits(W& words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

template <typename W>
uint64_t get_bits(const W& words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1) << i;
  }
  return value;
}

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
};

// a byte range of memory that answers with SLVERR
struct ErrorRange {
  uint64_t first;
  uint64_t last;
};

class SliceSmoke {
 public:
  SliceSmoke() : bench_(7) {}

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
      put_bits(dut->cfg_way_mask, c * 16, 16, 0xffff);
      put_bits(dut->cfg_tb_rate, c * 9, 9, 256);
      put_bits(dut->cfg_tb_depth, c * 16, 16, 1024);
    }
    dut->cfg_weight = weights;
    dut->cfg_quota = quotas;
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
    put_bits(dut->bcast_desc, 0, 1, 1);
    put_bits(dut->bcast_desc, kDescVersion, 8, version);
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
    uint32_t miss_id = next_id_ % 32;
    bool offer = !issue_.empty() && waiting_.count(miss_id) == 0;
    dut->s_req_valid = offer;
    if (offer) {
      const Pending& p = issue_.front();
      for (int i = 0; i < 5; ++i) dut->s_req_data[i] = 0;
      put_bits(dut->s_req_data, 3, 5, miss_id);
      put_bits(dut->s_req_data, 8, 10, p.slot);
      put_bits(dut->s_req_data, 18, 8, p.version);
      put_bits(dut->s_req_data, kReqTile, 32, p.tile >> 8);
      put_bits(dut->s_req_data, kReqLine, 1, p.line);
      put_bits(dut->s_req_data, kReqSector, 1, p.sector);
      put_bits(dut->s_req_data, kReqComp, 1, p.comp);
      put_bits(dut->s_req_data, kReqMetaAddr, 40, p.meta_addr);
      put_bits(dut->s_req_data, kReqMetaNibble, 1, p.nibble);
    }
    dut->m_fill_ready = bench_.chance(0.7);

    // memory: one beat per clock from the oldest due read
    dut->m_axi_rvalid = 0;
    if (!reads_open_.empty() && reads_open_.front().due <= cycle_) {
      Read& r = reads_open_.front();
      dut->m_axi_rvalid = 1;
      dut->m_axi_rid = r.id;
      dut->m_axi_rresp = failing(r.addr) ? kRespSlvErr : 0;
      dut->m_axi_rlast = r.beats == 1;
      auto meta = meta_lines_.find(r.addr);
      for (int b = 0; b < 32; ++b) {
        put_bits(dut->m_axi_rdata, 8 * b, 8, meta != meta_lines_.end() ? meta->second[b] : memory_byte(r.addr + b));
      }
    }
    bench_.settle();

    bool req_take = offer && dut->s_req_ready;
    if (dut->m_axi_arvalid && dut->m_axi_arready) {
      int beats = int(dut->m_axi_arlen) + 1;
      uint64_t delay = beats == 8 ? uint64_t(tile_delay_) : 0;
      reads_open_.push_back({int(dut->m_axi_arid), uint64_t(dut->m_axi_araddr), beats,
                             cycle_ + 100 + bench_.below(60) + delay});
      ++reads_;
    }
    if (dut->m_axi_rvalid && dut->m_axi_rready) {
      Read& r = reads_open_.front();
      r.addr += 32;
      if (--r.beats == 0) reads_open_.pop_front();
    }
    if (dut->m_fill_valid && dut->m_fill_ready) {
      int id = int(get_bits(dut->m_fill_data, 3, 5));
      auto it = waiting_.find(id);
      if (it == waiting_.end()) {
        check(false, "fill without a request");
      } else {
        const Pending& p = it->second;
        uint64_t base = p.tile + p.line * 128 + p.sector * 64;
        if (p.expect_error) {
          check(get_bits(dut->m_fill_data, 8, 1) == 1, "fill of a failed tile carries an error");
        } else {
          bool ok = get_bits(dut->m_fill_data, 8, 1) == 0;
          for (int b = 0; b < 64 && ok; ++b) ok = get_bits(dut->m_fill_data, 9 + 8 * b, 8) == memory_byte(base + b);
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

  bool failing(uint64_t addr) const {
    for (const ErrorRange& range : errors_) {
      if (addr >= range.first && addr <= range.last) return true;
    }
    return false;
  }
};

}  // namespace

int main(int argc, char** argv) {
  SliceSmoke smoke;
  bool errors = false;
  std::string known;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg == "--errors") {
      errors = true;
    } else if (arg == "--known" && i + 1 < argc) {
      known = argv[++i];
    }
  }
  return errors ? smoke.run_errors(known) : smoke.run();
}
