#include <algorithm>
#include <cmath>
#include <deque>
#include <initializer_list>
#include <string>
#include <vector>

#include "harness.h"
#include "report.h"

static const int kCtx = 8;
static const int kIds = 64;
static const int kBeatWords = 8;
static const uint64_t kWatchdog = 600000;

// AXI4 encodings
static const int kRespOkay = 0;
static const int kRespSlverr = 2;
static const int kRespDecerr = 3;

struct Read {
  int id;
  uint64_t addr;
  int len;
  int ctx;
};

struct BusRead {
  Read read;
  uint64_t due;
  int next_beat;
  int error_beat;
  int error_resp;
};

struct Beat {
  int id;
  uint32_t data[kBeatWords];
  bool error;
  bool last;
  int ctx;
};

struct Setup {
  int weight[kCtx] = {1, 1, 1, 1, 1, 1, 1, 1};
  int tb_rate[kCtx] = {256, 256, 256, 256, 256, 256, 256, 256};
  int tb_depth[kCtx] = {1024, 1024, 1024, 1024, 1024, 1024, 1024, 1024};
  int floor[kCtx] = {0, 0, 0, 0, 0, 0, 0, 0};
  int beat_cap = 256;
  // ids a context may use, [first, last]
  int id_first[kCtx] = {0, 0, 0, 0, 0, 0, 0, 0};
  int id_last[kCtx] = {63, 63, 63, 63, 63, 63, 63, 63};
  double ctx_rate[kCtx] = {0.1, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1, 0.1};
  double arready_rate = 1.0;
  double beat_rate = 1.0;
  int latency_low = 100;
  int latency_high = 300;
  double error_rate = 0.0;
  bool raw_only = false;
  bool single_beat = false;
  int watch_beats = 0;

  void only(std::initializer_list<int> busy) {
    for (int c = 0; c < kCtx; c++) ctx_rate[c] = 0.0;
    for (int c : busy) ctx_rate[c] = 1.0;
  }

  void ids(int ctx, int first, int last) {
    id_first[ctx] = first;
    id_last[ctx] = last;
  }
};

static uint32_t beat_word(const Read& read, int beat, int word) {
  uint64_t mix = read.addr * 0x9e3779b97f4a7c15ull + static_cast<uint64_t>(beat) * 0x100000001b3ull +
                 static_cast<uint64_t>(word) * 0xc2b2ae3d27d4eb4full + static_cast<uint64_t>(read.id);
  mix ^= mix >> 29;
  return static_cast<uint32_t>(mix * 0xbf58476d1ce4e5b9ull >> 32);
}

class PortBench {
 public:
  explicit PortBench(uint32_t seed) : bench_(seed) {}

  Bench& bench() { return bench_; }

  void configure(const Setup& setup) {
    // reads granted under a higher cap may still reach AR in the next few clocks
    if (setup.beat_cap < setup_.beat_cap) {
      lowered_cap_ = bench_.cycle() < lowered_until_ ? std::max(lowered_cap_, setup_.beat_cap) : setup_.beat_cap;
      lowered_until_ = bench_.cycle() + 4;
    }
    setup_ = setup;
    Vdut* dut = bench_.dut();
    uint32_t weights = 0;
    uint64_t floors = 0;
    for (int c = 0; c < kCtx; c++) {
      weights |= static_cast<uint32_t>(setup.weight[c] & 15) << (4 * c);
      floors |= static_cast<uint64_t>(setup.floor[c] & 127) << (7 * c);
    }
    dut->cfg_weight = weights;
    dut->cfg_floor = floors;
    for (int c = 0; c < kCtx; c++) {
      uint32_t rate = static_cast<uint32_t>(setup.tb_rate[c]);
      uint32_t depth = static_cast<uint32_t>(setup.tb_depth[c]);
      put_bits(dut->cfg_tb_rate, 9 * c, 9, &rate);
      put_bits(dut->cfg_tb_depth, 16 * c, 16, &depth);
    }
    dut->cfg_beat_cap = static_cast<uint16_t>(setup.beat_cap);
  }

  // reset with traffic possibly in flight; the memory and the requester start over
  bool reset(int clocks, int disabled_clocks) {
    Vdut* dut = bench_.dut();
    dut->rst_n = 0;
    dut->enable = 0;
    dut->s_rd_valid = 0;
    dut->m_axi_arready = 0;
    dut->m_axi_rvalid = 0;
    bool quiet = true;
    for (int i = 0; i < clocks; i++) {
      bench_.settle();
      if (i > 0 && (dut->s_rd_ready || dut->m_axi_arvalid || dut->m_axi_rready || dut->m_beat_valid)) quiet = false;
      bench_.tick();
    }
    dut->rst_n = 1;
    for (int id = 0; id < kIds; id++) {
      id_busy_[id] = false;
      id_reads_[id] = 0;
      bus_[id].clear();
      presented_[id].clear();
    }
    for (int c = 0; c < kCtx; c++) {
      pending_[c].clear();
      ctx_issued_[c] = 0.0;
      ctx_bus_beats_[c] = 0;
      ctx_bus_peak_[c] = 0;
      ctx_presented_beats_[c] = 0;
      issue_waits_[c].clear();
    }
    expected_.clear();
    presenting_ = false;
    bus_beats_ = 0;
    max_bus_beats_ = 0;
    issued_beats_ = 0;
    reset_cycle_ = bench_.cycle();
    for (int i = 0; i < disabled_clocks; i++) {
      bench_.settle();
      if (dut->m_axi_arvalid || dut->m_axi_rready) quiet = false;
      bench_.tick();
    }
    dut->enable = 1;
    return quiet;
  }

  void clear_counts() {
    for (int c = 0; c < kCtx; c++) ctx_beats_[c] = 0;
    window_start_ = bench_.cycle();
  }

  bool step(bool generate) {
    Vdut* dut = bench_.dut();
    if (generate) generate_reads();

    // read request, presented only where the context has room
    bench_.settle();
    int chosen = -1;
    for (int offset = 0; offset < kCtx; offset++) {
      int c = (present_pointer_ + offset) % kCtx;
      if (!pending_[c].empty() && ((dut->s_rd_ready >> c) & 1u)) {
        chosen = c;
        break;
      }
    }
    if (chosen >= 0) {
      const Read& read = pending_[chosen].front();
      dut->s_rd_valid = 1;
      dut->s_rd_id = static_cast<uint8_t>(read.id);
      dut->s_rd_addr = read.addr;
      dut->s_rd_len = static_cast<uint8_t>(read.len);
      dut->s_rd_ctx = static_cast<uint8_t>(read.ctx);
      // the port releases a beat up to two clocks late, so two beats of slack are left
      int committed = ctx_bus_beats_[read.ctx] + ctx_presented_beats_[read.ctx] + read.len + 1;
      presented_[read.id].push_back(Presented{bench_.cycle(), committed <= setup_.watch_beats - 2, read.len + 1});
      ctx_presented_beats_[read.ctx] += read.len + 1;
    } else {
      dut->s_rd_valid = 0;
    }

    // memory side
    dut->m_axi_arready = bench_.chance(setup_.arready_rate) ? 1 : 0;
    if (!presenting_ && bench_.chance(setup_.beat_rate)) pick_beat();
    dut->m_axi_rvalid = presenting_ ? 1 : 0;
    if (presenting_) {
      const BusRead& bus = bus_[beat_id_].front();
      dut->m_axi_rid = static_cast<uint8_t>(beat_id_);
      uint32_t words[kBeatWords];
      for (int w = 0; w < kBeatWords; w++) words[w] = beat_word(bus.read, bus.next_beat, w);
      put_bits(dut->m_axi_rdata, 0, 256, words);
      dut->m_axi_rresp = static_cast<uint8_t>(bus.next_beat == bus.error_beat ? bus.error_resp : kRespOkay);
      dut->m_axi_rlast = bus.next_beat == bus.read.len ? 1 : 0;
    }
    bench_.settle();

    bool ok = true;
    if (dut->fill_stat_beat != dut->m_beat_valid) {
      fail("fill_stat_beat differs from m_beat_valid");
      ok = false;
    }
    if (dut->m_beat_valid) ok &= check_beat();

    bool ar_fire = dut->m_axi_arvalid && dut->m_axi_arready;
    bool r_fire = dut->m_axi_rvalid && dut->m_axi_rready;
    if (ar_fire) ok &= accept_read();
    if (r_fire) take_beat();

    if (!bench_.tick()) {
      fail("assertion failed at cycle " + std::to_string(bench_.cycle()));
      ok = false;
    }
    if (chosen >= 0) {
      pending_[chosen].pop_front();
      present_pointer_ = (chosen + 1) % kCtx;
    }
    return ok;
  }

  bool idle() const {
    for (int id = 0; id < kIds; id++) {
      if (id_busy_[id]) return false;
    }
    return expected_.empty();
  }

  void fail(const std::string& text) { failures_.add(text); }
  std::string take_error() { return failures_.take(); }

  uint64_t ctx_beats(int c) const { return ctx_beats_[c]; }
  uint64_t window() const { return bench_.cycle() - window_start_; }
  int max_bus_beats() const { return max_bus_beats_; }
  uint64_t reads_done() const { return reads_done_; }
  uint64_t beats_seen() const { return beats_seen_; }
  int ctx_bus_peak(int c) const { return ctx_bus_peak_[c]; }
  // clocks from presenting a read to its AR handshake, for reads that fit in watch_beats with the
  // context's earlier reads
  const std::vector<uint64_t>& issue_waits(int c) const { return issue_waits_[c]; }

 private:
  void generate_reads() {
    for (int c = 0; c < kCtx; c++) {
      if (!bench_.chance(setup_.ctx_rate[c])) continue;
      int span = setup_.id_last[c] - setup_.id_first[c] + 1;
      int start = static_cast<int>(bench_.below(static_cast<uint32_t>(span)));
      int id = -1;
      for (int offset = 0; offset < span; offset++) {
        int candidate = setup_.id_first[c] + (start + offset) % span;
        if (!id_busy_[candidate]) {
          id = candidate;
          break;
        }
      }
      if (id < 0) continue;
      id_busy_[id] = true;
      id_ctx_[id] = c;
      uint64_t tile = (static_cast<uint64_t>(bench_.word()) << 8) & 0xffffffff00ull;
      tile |= static_cast<uint64_t>(bench_.below(256)) << 32;
      int kind = setup_.raw_only ? 0 : static_cast<int>(bench_.below(3));
      if (setup_.single_beat) {
        pending_[c].push_back(Read{id, tile, 0, c});
        id_reads_[id] = 1;
      } else if (kind == 2) {
        // metadata line, then the whole tile under the same id
        uint64_t meta = (static_cast<uint64_t>(bench_.word()) << 5) & 0xffffffffe0ull;
        pending_[c].push_back(Read{id, meta, 0, c});
        pending_[c].push_back(Read{id, tile, 7, c});
        id_reads_[id] = 2;
      } else {
        int len = kind == 0 ? 7 : static_cast<int>(bench_.below(7));
        pending_[c].push_back(Read{id, tile, len, c});
        id_reads_[id] = 1;
      }
    }
  }

  bool accept_read() {
    Vdut* dut = bench_.dut();
    Read read{dut->m_axi_arid, dut->m_axi_araddr, dut->m_axi_arlen, id_ctx_[dut->m_axi_arid]};
    if (!id_busy_[read.id]) {
      fail("read issued under idle id " + std::to_string(read.id));
      return false;
    }
    if (dut->m_axi_arsize != 5 || dut->m_axi_arburst != 1 || dut->m_axi_arcache != 3 || dut->m_axi_arprot != 0) {
      fail("read address attributes wrong");
      return false;
    }
    if ((read.addr & 0xfff) + 32ull * (read.len + 1) > 4096) {
      fail("burst crosses 4 KiB");
      return false;
    }
    bus_beats_ += read.len + 1;
    issued_beats_ += read.len + 1;
    max_bus_beats_ = std::max(max_bus_beats_, bus_beats_);
    ctx_bus_beats_[read.ctx] += read.len + 1;
    ctx_bus_peak_[read.ctx] = std::max(ctx_bus_peak_[read.ctx], ctx_bus_beats_[read.ctx]);
    if (!presented_[read.id].empty()) {
      const Presented& offer = presented_[read.id].front();
      if (offer.watched) issue_waits_[read.ctx].push_back(bench_.cycle() - offer.cycle);
      ctx_presented_beats_[read.ctx] -= offer.beats;
      presented_[read.id].pop_front();
    }
    int cap = bench_.cycle() < lowered_until_ ? std::max(lowered_cap_, setup_.beat_cap) : setup_.beat_cap;
    if (bus_beats_ > cap) {
      fail("outstanding beats " + std::to_string(bus_beats_) + " above cap " + std::to_string(setup_.beat_cap));
      return false;
    }
    // a bucket gains rate/256 beats per clock from full, so issue can never pass this line
    for (int c = 0; c < kCtx; c++) {
      if (setup_.tb_rate[c] < 256 && c == read.ctx) {
        ctx_issued_[c] += read.len + 1;
        double allowed = setup_.tb_depth[c] + setup_.tb_rate[c] / 256.0 * (bench_.cycle() - reset_cycle_);
        if (ctx_issued_[c] > allowed + 1e-9) {
          fail("context " + std::to_string(c) + " issued " + std::to_string(ctx_issued_[c]) + " beats, bucket allows " +
               std::to_string(allowed));
          return false;
        }
      }
    }
    BusRead bus;
    bus.read = read;
    bus.due = bench_.cycle() + setup_.latency_low +
              bench_.below(static_cast<uint32_t>(setup_.latency_high - setup_.latency_low + 1));
    bus.next_beat = 0;
    bus.error_beat = -1;
    bus.error_resp = kRespOkay;
    if (bench_.chance(setup_.error_rate)) {
      bus.error_beat = static_cast<int>(bench_.below(static_cast<uint32_t>(read.len + 1)));
      bus.error_resp = bench_.chance(0.5) ? kRespSlverr : kRespDecerr;
    }
    bus_[read.id].push_back(bus);
    return true;
  }

  // reads of one id return in order, reads of different ids interleave beat by beat
  void pick_beat() {
    int candidates[kIds];
    int count = 0;
    for (int id = 0; id < kIds; id++) {
      if (!bus_[id].empty() && bus_[id].front().due <= bench_.cycle()) candidates[count++] = id;
    }
    if (count == 0) return;
    beat_id_ = candidates[bench_.below(static_cast<uint32_t>(count))];
    presenting_ = true;
  }

  void take_beat() {
    BusRead& bus = bus_[beat_id_].front();
    Beat beat;
    beat.id = beat_id_;
    for (int w = 0; w < kBeatWords; w++) beat.data[w] = beat_word(bus.read, bus.next_beat, w);
    beat.error = bus.next_beat == bus.error_beat;
    beat.last = bus.next_beat == bus.read.len;
    beat.ctx = bus.read.ctx;
    expected_.push_back(beat);
    bus_beats_--;
    ctx_bus_beats_[bus.read.ctx]--;
    bus.next_beat++;
    if (beat.last) bus_[beat_id_].pop_front();
    presenting_ = false;
  }

  bool check_beat() {
    Vdut* dut = bench_.dut();
    if (expected_.empty()) {
      fail("beat with nothing expected at cycle " + std::to_string(bench_.cycle()));
      return false;
    }
    Beat want = expected_.front();
    expected_.pop_front();
    uint32_t data[kBeatWords];
    get_bits(dut->m_beat_data, 0, 256, data);
    bool same = dut->m_beat_id == want.id && dut->m_beat_error == want.error && dut->m_beat_last == want.last &&
                dut->fill_stat_ctx == want.ctx;
    for (int w = 0; w < kBeatWords; w++) same = same && data[w] == want.data[w];
    if (!same) {
      fail("beat of id " + std::to_string(want.id) + " differs at cycle " + std::to_string(bench_.cycle()));
      return false;
    }
    beats_seen_++;
    ctx_beats_[want.ctx]++;
    if (want.last && --id_reads_[want.id] == 0) {
      id_busy_[want.id] = false;
      reads_done_++;
    }
    return true;
  }

  Bench bench_;
  Setup setup_;
  Failures failures_;
  bool id_busy_[kIds] = {};
  int id_reads_[kIds] = {};
  int id_ctx_[kIds] = {};
  std::deque<Read> pending_[kCtx];
  std::deque<BusRead> bus_[kIds];
  std::deque<Beat> expected_;
  int present_pointer_ = 0;
  bool presenting_ = false;
  int beat_id_ = 0;
  int bus_beats_ = 0;
  int max_bus_beats_ = 0;
  int lowered_cap_ = 0;
  uint64_t lowered_until_ = 0;
  int ctx_bus_beats_[kCtx] = {};
  int ctx_bus_peak_[kCtx] = {};
  struct Presented {
    uint64_t cycle;
    bool watched;
    int beats;
  };
  std::deque<Presented> presented_[kIds];
  int ctx_presented_beats_[kCtx] = {};
  std::vector<uint64_t> issue_waits_[kCtx];
  uint64_t issued_beats_ = 0;
  double ctx_issued_[kCtx] = {};
  uint64_t reset_cycle_ = 0;
  uint64_t ctx_beats_[kCtx] = {};
  uint64_t window_start_ = 0;
  uint64_t reads_done_ = 0;
  uint64_t beats_seen_ = 0;
};

static bool drain(PortBench& port, uint64_t limit) {
  for (uint64_t i = 0; i < limit; i++) {
    if (!port.step(false)) return false;
    if (port.idle()) return true;
  }
  port.fail("reads still outstanding after the drain");
  return false;
}

// a warm-up, then a window of clocks counted from zero
static bool measure(PortBench& port, const Setup& setup, int disabled_clocks, uint64_t warm_up, uint64_t window) {
  port.configure(setup);
  bool ok = port.reset(3, disabled_clocks);
  ok = ok && run_clocks(port, warm_up, kWatchdog, true);
  port.clear_counts();
  return ok && run_clocks(port, window, kWatchdog, true);
}

// share of beats between two saturated contexts
static void fairness(PortBench& port, Tally& tally, int weight0, int weight1, int floor1 = 0, int beat_cap = 256) {
  Setup setup;
  setup.weight[0] = weight0;
  setup.weight[1] = weight1;
  setup.floor[1] = floor1;
  setup.beat_cap = beat_cap;
  setup.only({0, 1});
  setup.ids(0, 0, 39);
  setup.ids(1, 40, 63);
  bool ok = measure(port, setup, 4, 10000, 40000);
  double beats0 = static_cast<double>(port.ctx_beats(0));
  double beats1 = static_cast<double>(port.ctx_beats(1));
  double share0 = beats0 / (beats0 + beats1);
  double want0 = static_cast<double>(weight0) / (weight0 + weight1);
  double rate = (beats0 + beats1) / static_cast<double>(port.window());
  std::string name = "weights " + std::to_string(weight0) + ":" + std::to_string(weight1);
  if (floor1) name += ", context 1 floor " + std::to_string(floor1) + ", cap " + std::to_string(beat_cap);
  tally.record(name + " beats within 5% of shares",
               ok && std::fabs(share0 - want0) <= 0.05 * want0 && std::fabs((1 - share0) - (1 - want0)) <= 0.05 * (1 - want0),
               "share " + std::to_string(share0) + " expected " + std::to_string(want0) + " " + port.take_error());
  tally.record(name + " port saturated", floor1 || rate >= 0.9, "beats per clock " + std::to_string(rate));
  std::printf("%s: context 0 share %.4f (expected %.4f), %.3f beats per clock, peak outstanding %d\n", name.c_str(),
              share0, want0, rate, port.max_bus_beats());
}

// port bandwidth at the reset cap and a fixed latency, with and without floors
static void bandwidth(PortBench& port, Tally& tally, int busy_floor, int idle_floor) {
  Setup setup;
  setup.only({0, 1});
  setup.floor[1] = busy_floor;
  setup.floor[2] = idle_floor;
  setup.beat_cap = 128;
  setup.latency_low = 128;
  setup.latency_high = 128;
  setup.raw_only = true;
  setup.ids(0, 0, 31);
  setup.ids(1, 32, 63);
  bool ok = measure(port, setup, 0, 5000, 20000);
  double rate = static_cast<double>(port.ctx_beats(0) + port.ctx_beats(1)) / static_cast<double>(port.window());
  std::string name = "cap 128, latency 128, floors: busy context " + std::to_string(busy_floor) + ", idle context " +
                     std::to_string(idle_floor);
  tally.record(name + " delivered", ok && drain(port, 5000), port.take_error());
  std::printf("%s: %.3f beats per clock\n", name.c_str(), rate);
}

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  PortBench port(0x5eed0009u);

  // random reads, random latency, interleaving and errors under a small cap
  {
    Setup setup;
    for (int c = 0; c < kCtx; c++) setup.weight[c] = 1 + static_cast<int>(port.bench().below(15));
    setup.beat_cap = 64;
    setup.arready_rate = 0.7;
    setup.beat_rate = 0.8;
    setup.latency_low = 20;
    setup.latency_high = 150;
    setup.error_rate = 0.05;
    port.configure(setup);
    bool quiet = port.reset(4, 20);
    tally.record("quiet in reset and while disabled", quiet, "a valid or ready output was high");
    bool ok = run_clocks(port, 30000, kWatchdog, true) && drain(port, 10000);
    tally.record("random reads delivered in order with errors", ok, port.take_error());
    tally.record("cap of 64 beats reached, never passed", port.max_bus_beats() <= 64 && port.max_bus_beats() >= 56,
                 "peak " + std::to_string(port.max_bus_beats()));
    std::printf("random: %llu reads, %llu beats, peak outstanding %d of 64\n",
                static_cast<unsigned long long>(port.reads_done()), static_cast<unsigned long long>(port.beats_seen()),
                port.max_bus_beats());
  }

  // smallest cap
  {
    Setup setup;
    setup.beat_cap = 8;
    setup.latency_low = 10;
    setup.latency_high = 40;
    for (int c = 0; c < kCtx; c++) setup.ctx_rate[c] = 0.2;
    port.configure(setup);
    bool ok = port.reset(2, 0);
    ok = ok && run_clocks(port, 5000, kWatchdog, true) && drain(port, 5000);
    tally.record("cap of 8 beats", ok && port.max_bus_beats() <= 8, port.take_error());
  }

  fairness(port, tally, 3, 1);
  fairness(port, tally, 1, 1);

  // a light context with a floor beside a saturated one, without and with its floor
  {
    uint64_t longest[3] = {};
    int peaks[3] = {};
    for (int floored = 0; floored < 3; floored++) {
      Setup setup;
      for (int c = 0; c < kCtx; c++) setup.ctx_rate[c] = 0.0;
      setup.ctx_rate[0] = 0.02;
      setup.ctx_rate[1] = 1.0;
      setup.floor[0] = floored ? 16 : 0;
      // with the streamer floored too, the light context owns 32 * 16 / 17 beats of the reserve, rounded to 30
      setup.floor[1] = floored == 2 ? 1 : 0;
      setup.beat_cap = 128;
      setup.raw_only = true;
      setup.watch_beats = floored == 2 ? 30 : 32;
      setup.ids(0, 0, 15);
      setup.ids(1, 16, 63);
      port.configure(setup);
      bool ok = port.reset(3, 0);
      ok = ok && run_clocks(port, 40000, kWatchdog, true) && drain(port, 5000);
      const std::vector<uint64_t>& waits = port.issue_waits(0);
      for (uint64_t wait : waits) longest[floored] = std::max(longest[floored], wait);
      peaks[floored] = port.ctx_bus_peak(1);
      std::string name = floored == 2 ? "with a floor beside a floored stream" : floored ? "with a floor" : "without a floor";
      std::string within = std::to_string(setup.watch_beats);
      tally.record("light context " + name + " delivered", ok && waits.size() >= 100,
                   std::to_string(waits.size()) + " reads within " + within + " beats " + port.take_error());
      std::printf("light context %s: %zu reads within %s beats, longest wait for the bus %llu clocks, saturated "
                  "context peak %d beats\n",
                  name.c_str(), waits.size(), within.c_str(), static_cast<unsigned long long>(longest[floored]),
                  peaks[floored]);
    }
    // a quarter of 128 is held back, and a read that fits the reserve waits only for the read address register
    tally.record("saturated context held to 96 beats beside a floor", peaks[1] <= 96 && peaks[0] > 96,
                 "peaks " + std::to_string(peaks[0]) + " and " + std::to_string(peaks[1]));
    tally.record("floored context never waits for the cap", longest[1] <= 4,
                 "longest wait " + std::to_string(longest[1]) + " clocks");
    tally.record("floored stream leaves the light context its part", longest[2] <= 4 && peaks[2] <= 98,
                 "longest wait " + std::to_string(longest[2]) + " clocks, stream peak " + std::to_string(peaks[2]));
  }

  // the floored context has the lower weight, so its reserve picks are charged to its deficit
  fairness(port, tally, 3, 1, 1, 128);

  bandwidth(port, tally, 0, 0);
  bandwidth(port, tally, 16, 0);
  bandwidth(port, tally, 0, 16);

  // one context presenting one-beat reads every clock has one issued every clock
  {
    Setup setup;
    setup.only({4});
    setup.single_beat = true;
    setup.latency_low = 10;
    setup.latency_high = 20;
    bool ok = measure(port, setup, 0, 1000, 10000);
    double rate = static_cast<double>(port.ctx_beats(4)) / static_cast<double>(port.window());
    tally.record("one-beat reads of one context back to back", ok && rate >= 0.99,
                 "reads per clock " + std::to_string(rate) + " " + port.take_error());
    std::printf("one-beat reads of one context: %.3f reads per clock\n", rate);
  }

  // token bucket at a quarter beat per clock, reset arriving in mid-traffic
  {
    Setup setup;
    setup.only({2});
    setup.tb_rate[2] = 64;
    setup.tb_depth[2] = 16;
    bool ok = measure(port, setup, 0, 5000, 20000);
    double rate = static_cast<double>(port.ctx_beats(2)) / static_cast<double>(port.window());
    tally.record("token bucket rate 64/256 within 5%", ok && std::fabs(rate - 0.25) <= 0.0125,
                 "rate " + std::to_string(rate) + " " + port.take_error());
    std::printf("token bucket: %.4f beats per clock, expected 0.25\n", rate);
  }

  // traffic after a reset in mid-traffic
  {
    Setup setup;
    setup.beat_cap = 128;
    setup.arready_rate = 0.8;
    setup.latency_low = 30;
    setup.latency_high = 90;
    setup.error_rate = 0.02;
    port.configure(setup);
    bool ok = port.reset(3, 0);
    ok = ok && run_clocks(port, 8000, kWatchdog, true) && drain(port, 5000);
    tally.record("traffic after a mid-traffic reset", ok, port.take_error());
  }

  // FLOOR and BEAT_CAP written under traffic, some writes landing while the parts of the last one are
  // still being formed; the bound checker judges the parts in force in every clock
  {
    Setup setup;
    for (int c = 0; c < kCtx; c++) setup.ctx_rate[c] = 0.0;
    setup.ctx_rate[0] = 0.01;
    setup.ctx_rate[1] = 1.0;
    setup.ctx_rate[2] = 0.005;
    setup.ctx_rate[3] = 0.01;
    setup.floor[0] = 16;
    setup.floor[3] = 4;
    setup.beat_cap = 128;
    setup.raw_only = true;
    setup.error_rate = 0.02;
    setup.ids(0, 0, 15);
    setup.ids(1, 16, 47);
    setup.ids(2, 48, 55);
    setup.ids(3, 56, 63);
    port.configure(setup);
    bool ok = port.reset(3, 0);
    const int caps[] = {16, 48, 64, 96, 128, 128};
    const int floored[] = {0, 2, 3};
    int writes = 0;
    int close_writes = 0;
    uint64_t next_write = 0;
    for (uint64_t clock = 0; ok && clock < 30000; clock++) {
      if (clock == next_write) {
        bool cap_write = port.bench().below(4) == 0;
        if (cap_write) {
          setup.beat_cap = caps[port.bench().below(6)];
        } else {
          // floors of at most 16 on three contexts stay inside the register rules
          setup.floor[floored[port.bench().below(3)]] = static_cast<int>(port.bench().below(17));
        }
        port.configure(setup);
        writes++;
        bool close = port.bench().below(4) == 0;
        if (close) close_writes++;
        next_write = clock + (close ? 1 + port.bench().below(12) : 20 + port.bench().below(100));
      }
      ok = run_clocks(port, 1, kWatchdog, true);
    }
    ok = ok && drain(port, 10000);
    tally.record("FLOOR and BEAT_CAP written under traffic", ok && writes >= 100, port.take_error());
    std::printf("settings under traffic: %d writes, %d of them within 12 clocks of the one before\n", writes,
                close_writes);
  }

  std::printf("cycles %llu\n", static_cast<unsigned long long>(port.bench().cycle()));
  return tally.finish();
}
