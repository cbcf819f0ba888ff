#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <vector>

#include "../common/harness.h"

namespace {

constexpr uint64_t kWatchdog = 400000;
constexpr int kReqTile = 62, kReqLine = 94, kReqSector = 95;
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
};

class SliceSmoke {
 public:
  SliceSmoke() : bench_(7) {}

  int run() {
    Vdut* dut = bench_.dut();
    dut->rst_n = 0;
    dut->enable = 0;
    idle_inputs();
    for (int i = 0; i < 4; ++i) step();
    dut->rst_n = 1;
    while (!dut->init_done && cycle_ < 4096) step();
    check(dut->init_done, "slice init walk ends");
    dut->enable = 1;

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
    }
    dut->m_fill_ready = bench_.chance(0.7);

    // memory: one beat per clock from the oldest due read
    dut->m_axi_rvalid = 0;
    if (!reads_open_.empty() && reads_open_.front().due <= cycle_) {
      Read& r = reads_open_.front();
      dut->m_axi_rvalid = 1;
      dut->m_axi_rid = r.id;
      dut->m_axi_rresp = 0;
      dut->m_axi_rlast = r.beats == 1;
      for (int b = 0; b < 32; ++b) put_bits(dut->m_axi_rdata, 8 * b, 8, memory_byte(r.addr + b));
    }
    bench_.settle();

    bool req_take = offer && dut->s_req_ready;
    if (dut->m_axi_arvalid && dut->m_axi_arready) {
      reads_open_.push_back({int(dut->m_axi_arid), uint64_t(dut->m_axi_araddr), int(dut->m_axi_arlen) + 1,
                             cycle_ + 100 + bench_.below(60)});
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
        bool ok = get_bits(dut->m_fill_data, 8, 1) == 0;
        for (int b = 0; b < 64 && ok; ++b) ok = get_bits(dut->m_fill_data, 9 + 8 * b, 8) == memory_byte(base + b);
        check(ok, "fill data equals memory");
        waiting_.erase(it);
        ++answered_;
      }
    }
    hits_ += dut->stat_hit;
    misses_ += dut->stat_miss;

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
};

}  // namespace

int main() {
  SliceSmoke smoke;
  return smoke.run();
}
