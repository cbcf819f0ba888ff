#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "harness.h"
#include "lossless.h"
#include "reference.h"
#include "registers.h"

using namespace ctc;
using wide_port::field;
using wide_port::set_field;

namespace {

constexpr int kResetClocks = 8;
constexpr uint64_t kInitLimit = 2048;
constexpr uint64_t kDrainLimit = 20000;
constexpr int kLaneWords = kSectorBytes / 4;
constexpr uint64_t kRawBase = 0x5A00000000ull;
constexpr uint64_t kCodedBase = 0x5A00100000ull;
constexpr uint64_t kMetaBase = 0x5A00200000ull;

struct Pending {
  Quad quad;
  uint64_t accepted = 0;
};

struct LiteOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  bool has_expect = false;
  uint32_t expect = 0;
  uint32_t mask = 0xFFFFFFFFu;
};

// one line a clock of every port of the reduced top in hex, inputs first, in the order of the
// replay testbench
class VectorFile {
 public:
  bool open(const char* path) {
    file_ = std::fopen(path, "w");
    if (file_) std::fprintf(file_, "ctc_top vectors\n");
    return file_ != nullptr;
  }
  bool is_open() const { return file_ != nullptr; }

  void record(Vdut* d) {
    if (!file_) return;
    hex(d->rst_n, 1);
    hex(d->s_tex_req_valid, 1);
    hex(d->s_tex_req_slot, kSlotWidth);
    hex(d->s_tex_req_lane_valid, kLanes);
    hex(d->s_tex_req_x, kLanes * kCoordWidth);
    hex(d->s_tex_req_y, kLanes * kCoordWidth);
    hex(d->m_tex_rsp_ready, 1);
    hex(d->s_axil_awvalid, 1);
    hex(d->s_axil_awaddr, 16);
    hex(d->s_axil_awprot, 3);
    hex(d->s_axil_wvalid, 1);
    hex(d->s_axil_wdata, 32);
    hex(d->s_axil_wstrb, 4);
    hex(d->s_axil_bready, 1);
    hex(d->s_axil_arvalid, 1);
    hex(d->s_axil_araddr, 16);
    hex(d->s_axil_arprot, 3);
    hex(d->s_axil_rready, 1);
    hex(d->m_axi_arready, 1);
    hex(d->m_axi_rvalid, 1);
    hex(d->m_axi_rid, kAxiIdWidth);
    hex(d->m_axi_rdata, kBeatWords * 32);
    hex(d->m_axi_rresp, 2);
    hex(d->m_axi_rlast, 1);

    hex(d->s_tex_req_ready, 1);
    hex(d->m_tex_rsp_valid, 1);
    hex(d->m_tex_rsp_lane_valid, kLanes);
    hex(d->m_tex_rsp_lane_error, kLanes);
    hex(d->m_tex_rsp_data, kLanes * kSectorBytes * 8);
    hex(d->s_axil_awready, 1);
    hex(d->s_axil_wready, 1);
    hex(d->s_axil_bvalid, 1);
    hex(d->s_axil_bresp, 2);
    hex(d->s_axil_arready, 1);
    hex(d->s_axil_rvalid, 1);
    hex(d->s_axil_rdata, 32);
    hex(d->s_axil_rresp, 2);
    hex(d->m_axi_arvalid, 1);
    hex(d->m_axi_arid, kAxiIdWidth);
    hex(d->m_axi_araddr, kAddrWidth);
    hex(d->m_axi_arlen, 8);
    hex(d->m_axi_arsize, 3);
    hex(d->m_axi_arburst, 2);
    hex(d->m_axi_arcache, 4);
    hex(d->m_axi_arprot, 3);
    hex(d->m_axi_rready, 1);
    hex(d->irq, 1);
    std::fputc('\n', file_);
    first_ = true;
    clocks_++;
  }

  // the closing line is written only after a passing run, so a replay of a failed or cut run fails
  bool close(bool passed) {
    if (!file_) return true;
    if (passed) std::fprintf(file_, "end %llu\n", static_cast<unsigned long long>(clocks_));
    bool written = std::ferror(file_) == 0;
    written = std::fclose(file_) == 0 && written;
    file_ = nullptr;
    return written;
  }

 private:
  static constexpr int kSlotWidth = 10;
  static constexpr int kCoordWidth = 16;
  static constexpr int kAxiIdWidth = 6;
  static constexpr int kAddrWidth = 40;

  template <typename Port>
  void hex(const Port& port, int width) {
    if (!first_) std::fputc(' ', file_);
    first_ = false;
    for (int digit = (width + 3) / 4 - 1; digit >= 0; digit--) {
      int take = width - 4 * digit < 4 ? width - 4 * digit : 4;
      std::fputc("0123456789abcdef"[field(port, 4 * digit, take)], file_);
    }
  }

  FILE* file_ = nullptr;
  bool first_ = true;
  uint64_t clocks_ = 0;
};

struct Surface {
  uint32_t slot = 0;
  uint32_t width = 0;
  uint32_t height = 0;
  Descriptor descriptor;
};

class Env {
 public:
  explicit Env(uint32_t seed)
      : bench(seed), reference(memory), axi(memory, seed + 1, "memory port 0"), random_(seed) {
    reference.watch(&axi);
    axi.on_issue = [this](const AxiReadRecord& read) {
      if (trace) {
        std::printf("clock %llu: read 0x%010llx, %u beats\n", static_cast<unsigned long long>(read.issued),
                    static_cast<unsigned long long>(read.addr), read.beats);
      }
      if (read.addr >= kMetaBase) {
        meta_reads++;
      } else if (read.addr >= kCodedBase && read.beats < 8) {
        coded_reads++;
      }
    };
  }

  Bench bench;
  MemoryImage memory;
  Reference reference;
  RegisterModel registers;
  AxiMemory axi;
  VectorFile vectors;
  std::deque<Quad> quads;
  std::deque<Pending> inflight;
  std::deque<LiteOp> lite;
  std::string error;
  bool trace = false;
  uint64_t release_clock = 0;
  uint64_t ready_clock = 0;
  uint64_t answered = 0;
  uint64_t lane_errors = 0;
  uint64_t coded_reads = 0;
  uint64_t meta_reads = 0;

  Vdut* dut() { return bench.dut(); }
  uint64_t now() const { return bench.cycle(); }
  bool ok() const { return error.empty(); }
  void fail(const std::string& what) {
    if (error.empty()) error = "clock " + std::to_string(now()) + ": " + what;
  }
  bool chance(double probability) { return uniform_(random_) < probability; }
  uint32_t below(uint32_t limit) { return random_() % limit; }

  void reset() {
    in_reset_ = true;
    for (int i = 0; i < kResetClocks; i++) step();
    in_reset_ = false;
    release_clock = now();
    reference.reset(now());
  }

  void step() {
    drive();
    bench.settle();
    vectors.record(dut());
    observe(now());
    if (!bench.tick()) fail("assertion failed");
  }

  bool idle() const { return quads.empty() && !offering_ && inflight.empty() && lite.empty() && axi.idle(); }

  bool drain() {
    uint64_t begin = now();
    while (ok() && !idle()) {
      if (now() - begin > kDrainLimit) fail("not idle within " + std::to_string(kDrainLimit) + " clocks");
      step();
    }
    return ok();
  }

  void write(uint32_t addr, uint32_t data) {
    LiteOp op;
    op.write = true;
    op.addr = addr;
    op.data = data;
    lite.push_back(op);
  }

  void read(uint32_t addr, uint32_t expect, uint32_t mask = 0xFFFFFFFFu) {
    LiteOp op;
    op.addr = addr;
    op.has_expect = true;
    op.expect = expect;
    op.mask = mask;
    lite.push_back(op);
  }

  void commit(const Surface& surface) {
    for (int word = 0; word < kSlotWords; word++) {
      write(reg::slot(surface.slot, word), descriptor_word(surface.descriptor, word));
    }
  }

 private:
  void drive();
  void observe(uint64_t clock);

  bool in_reset_ = true;
  bool offering_ = false;
  Quad offer_;
  bool rsp_ready_ = false;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool ar_done_ = false;
  std::mt19937 random_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
};

void Env::drive() {
  Vdut* d = dut();
  d->rst_n = in_reset_ ? 0 : 1;

  if (!in_reset_ && !offering_ && !quads.empty() && chance(0.8)) {
    offering_ = true;
    offer_ = quads.front();
    quads.pop_front();
  }
  uint64_t x = 0;
  uint64_t y = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    x |= uint64_t(offer_.x[lane]) << (16 * lane);
    y |= uint64_t(offer_.y[lane]) << (16 * lane);
  }
  d->s_tex_req_valid = offering_;
  d->s_tex_req_slot = static_cast<uint16_t>(offer_.slot);
  d->s_tex_req_lane_valid = offer_.lane_valid;
  d->s_tex_req_x = x;
  d->s_tex_req_y = y;
  rsp_ready_ = !in_reset_ && chance(0.8);
  d->m_tex_rsp_ready = rsp_ready_;

  // one AXI4-Lite access at a time, address and data offered together
  const LiteOp* op = (!in_reset_ && !lite.empty()) ? &lite.front() : nullptr;
  bool writing = op && op->write;
  bool reading = op && !op->write;
  d->s_axil_awvalid = writing && !aw_done_;
  d->s_axil_awaddr = static_cast<uint16_t>(writing ? op->addr : 0);
  d->s_axil_awprot = 0;
  d->s_axil_wvalid = writing && !w_done_;
  d->s_axil_wdata = writing ? op->data : 0;
  d->s_axil_wstrb = 0xF;
  d->s_axil_bready = !in_reset_;
  d->s_axil_arvalid = reading && !ar_done_;
  d->s_axil_araddr = static_cast<uint16_t>(reading ? op->addr : 0);
  d->s_axil_arprot = 0;
  d->s_axil_rready = !in_reset_;

  const AxiR& beat = axi.r();
  bool active = !in_reset_ && beat.valid;
  d->m_axi_arready = !in_reset_ && axi.ar_ready();
  d->m_axi_rvalid = active;
  d->m_axi_rid = active ? beat.id : 0;
  d->m_axi_rresp = active ? beat.resp : 0;
  d->m_axi_rlast = active && beat.last;
  for (int word = 0; word < kBeatWords; word++) d->m_axi_rdata[word] = active ? beat.data[word] : 0;
}

void Env::observe(uint64_t clock) {
  Vdut* d = dut();
  if (in_reset_) return;

  if (!ready_clock && (d->s_tex_req_ready || d->s_axil_awready || d->s_axil_arready)) ready_clock = clock;
  if (!ready_clock && clock - release_clock > kInitLimit + 1) {
    fail("no port ready " + std::to_string(kInitLimit) + " clocks after reset");
  }

  // texture port
  if (d->s_tex_req_valid && d->s_tex_req_ready) {
    inflight.push_back({offer_, clock});
    offering_ = false;
  }
  if (d->m_tex_rsp_valid && rsp_ready_) {
    QuadResponse response;
    response.lane_valid = static_cast<uint8_t>(d->m_tex_rsp_lane_valid);
    response.lane_error = static_cast<uint8_t>(d->m_tex_rsp_lane_error);
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t words[kLaneWords];
      for (int word = 0; word < kLaneWords; word++) words[word] = d->m_tex_rsp_data[lane * kLaneWords + word];
      std::memcpy(response.data[lane], words, kSectorBytes);
    }
    if (inflight.empty()) {
      fail("texture response without an accepted quad");
    } else {
      Pending pending = inflight.front();
      inflight.pop_front();
      std::string why;
      if (!reference.check(pending.quad, pending.accepted, clock, response, &why)) {
        fail("quad accepted at " + std::to_string(pending.accepted) + ": " + why);
      }
      answered++;
      if (response.lane_error) lane_errors++;
    }
  }

  // configuration port
  if (!lite.empty()) {
    LiteOp& op = lite.front();
    if (d->s_axil_awvalid && d->s_axil_awready) aw_done_ = true;
    if (d->s_axil_wvalid && d->s_axil_wready) w_done_ = true;
    if (d->s_axil_arvalid && d->s_axil_arready) ar_done_ = true;
    if (op.write && d->s_axil_bvalid) {
      RegisterAccess access = registers.write(op.addr, op.data, 0xF);
      if (access.commit) reference.commit(access.slot, access.descriptor, clock);
      if (d->s_axil_bresp != access.resp) {
        fail("write " + std::to_string(op.addr) + ": BRESP " + std::to_string(d->s_axil_bresp));
      }
      lite.pop_front();
      aw_done_ = w_done_ = false;
    } else if (!op.write && d->s_axil_rvalid) {
      uint32_t data = d->s_axil_rdata;
      if (d->s_axil_rresp != 0 || (op.has_expect && (data & op.mask) != (op.expect & op.mask))) {
        char text[96];
        std::snprintf(text, sizeof text, "read 0x%04x: RRESP %u data 0x%08x, expected 0x%08x", op.addr,
                      unsigned(d->s_axil_rresp), data, op.expect & op.mask);
        fail(text);
      }
      lite.pop_front();
      ar_done_ = false;
    }
  } else if (d->s_axil_bvalid || d->s_axil_rvalid) {
    fail("AXI4-Lite response without an access");
  }

  // memory port, sampled before the edge as the model expects
  AxiAr ar;
  ar.valid = d->m_axi_arvalid;
  ar.id = d->m_axi_arid;
  ar.addr = d->m_axi_araddr;
  ar.len = d->m_axi_arlen;
  ar.size = d->m_axi_arsize;
  ar.burst = d->m_axi_arburst;
  ar.cache = d->m_axi_arcache;
  ar.prot = d->m_axi_arprot;
  axi.clock(clock, ar, d->m_axi_rready);
  if (!axi.violation().empty()) fail(axi.violation());
}

// surfaces

// 512-byte units for a row of 32-bit texel tiles, 8 texels and 256 bytes each
uint32_t pitch_of(uint32_t width) { return ((width + 7) / 8 * 256 + 511) / 512; }

Surface raw_surface(Env& env, uint32_t slot, uint32_t width, uint32_t height) {
  Surface surface;
  surface.slot = slot;
  surface.width = width;
  surface.height = height;
  Descriptor& descriptor = surface.descriptor;
  descriptor.enable = true;
  descriptor.texel = 2;
  descriptor.pitch = pitch_of(width);
  descriptor.base = kRawBase;
  descriptor.version = 17;
  descriptor.clear = 0x11223344u;
  uint64_t bytes = uint64_t((height + 7) / 8) * descriptor.pitch * 512;
  std::vector<uint8_t> data(bytes);
  for (auto& byte : data) byte = static_cast<uint8_t>(env.below(256));
  env.memory.write(descriptor.base, bytes, data.data());
  return surface;
}

// tiles are constant, coded and raw in turn
Surface coded_surface(Env& env, uint32_t slot, uint32_t width, uint32_t height) {
  Surface surface;
  surface.slot = slot;
  surface.width = width;
  surface.height = height;
  Descriptor& descriptor = surface.descriptor;
  descriptor.enable = true;
  descriptor.texel = 2;
  descriptor.compressed = true;
  descriptor.pitch = pitch_of(width);
  descriptor.base = kCodedBase;
  descriptor.meta = kMetaBase;
  descriptor.version = 200;
  descriptor.context = 3;
  descriptor.clear = 0x80402010u;

  for (uint32_t tile_y = 0; tile_y < (height + 7) / 8; tile_y++) {
    for (uint32_t tile_x = 0; tile_x < width / 8; tile_x++) {
      uint8_t raw[kTileBytes];
      int kind = (tile_x + tile_y) % 3;
      for (int texel = 0; texel < kTileTexels; texel++) {
        for (int channel = 0; channel < 4; channel++) {
          uint8_t clear = static_cast<uint8_t>(descriptor.clear >> (8 * channel));
          uint8_t value = clear;
          if (kind == 1) value = static_cast<uint8_t>(clear + env.below(8));
          if (kind == 2) value = static_cast<uint8_t>(env.below(256));
          raw[4 * texel + channel] = value;
        }
      }
      EncodedTile tile = encode_tile(raw, descriptor.clear);
      write_encoded_tile(env.memory, descriptor, tile_x, tile_y, tile.code, tile.payload);
    }
  }
  return surface;
}

// one quad per 2x2 footprint on a coarse grid, so every tile is touched
void cover(Env& env, const Surface& surface, uint32_t step) {
  for (uint32_t v = 0; v + 1 < surface.height; v += step) {
    for (uint32_t u = 0; u + 1 < surface.width; u += step) {
      Quad quad;
      quad.slot = surface.slot;
      quad.lane_valid = 0xF;
      for (int lane = 0; lane < kLanes; lane++) {
        quad.x[lane] = static_cast<uint16_t>(u + (lane & 1) + env.below(2));
        quad.y[lane] = static_cast<uint16_t>(v + (lane >> 1) + env.below(2));
      }
      env.quads.push_back(quad);
    }
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  bool trace = false;
  const char* record = nullptr;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--seed") == 0 && i + 1 < argc) seed = static_cast<uint32_t>(std::strtoul(argv[++i], nullptr, 0));
    if (std::strcmp(argv[i], "--trace") == 0) trace = true;
    if (std::strcmp(argv[i], "--record") == 0 && i + 1 < argc) record = argv[++i];
  }
  std::printf("seed %u\n", seed);
  Env env(seed);
  env.trace = trace;
  if (record && !env.vectors.open(record)) {
    std::printf("FAIL record: cannot write %s\n", record);
    return 1;
  }
  Tally tally;

  // a quad and a register read offered from the first clock after reset
  env.reset();
  Quad early;
  early.slot = 1;
  early.lane_valid = 0xF;
  env.quads.push_back(early);
  env.read(reg::kId, kIdValue);
  env.drain();
  std::printf("init walk %llu clocks\n", static_cast<unsigned long long>(env.ready_clock - env.release_clock));
  bool passed = env.ok() && env.answered == 1 && env.lane_errors == 1;
  tally.record("first-access", passed, env.error);

  // raw surface, misses then hits
  Surface raw = raw_surface(env, 5, 64, 32);
  env.commit(raw);
  env.read(reg::kStatus, 1, 1);
  env.drain();
  cover(env, raw, 4);
  env.drain();
  uint64_t reads = env.axi.reads_issued();
  cover(env, raw, 4);
  env.drain();
  std::printf("raw surface: %llu quads, %llu reads\n", static_cast<unsigned long long>(env.answered - 1),
              static_cast<unsigned long long>(reads));
  passed = passed && reads > 0;
  tally.record("raw", env.ok() && reads > 0, env.error.empty() ? "no read reached memory" : env.error);

  // compressed surface
  uint64_t before = env.answered;
  Surface coded = coded_surface(env, 9, 48, 16);
  env.commit(coded);
  env.drain();

  // the first miss brings in the metadata line, so later tiles are read as long as their codes
  Quad first;
  first.slot = coded.slot;
  first.lane_valid = 0x1;
  env.quads.push_back(first);
  env.drain();
  cover(env, coded, 4);
  env.drain();
  std::printf("compressed surface: %llu quads, %llu coded tile reads, %llu metadata reads\n",
              static_cast<unsigned long long>(env.answered - before), static_cast<unsigned long long>(env.coded_reads),
              static_cast<unsigned long long>(env.meta_reads));
  passed = passed && env.coded_reads > 0;
  tally.record("compressed", env.ok() && env.coded_reads > 0,
               env.error.empty() ? "no coded tile was read" : env.error);

  // only the early quad may have raised an error
  env.read(reg::kErrStatus, 1u << kErrSlotDisabled);
  env.drain();
  tally.record("errors", env.ok(), env.error);
  std::printf("%llu clocks, %llu quads answered\n", static_cast<unsigned long long>(env.now()),
              static_cast<unsigned long long>(env.answered));
  if (env.vectors.is_open()) {
    tally.record("record", env.vectors.close(passed && env.ok()), std::string("cannot write ") + record);
  }
  return tally.finish();
}
