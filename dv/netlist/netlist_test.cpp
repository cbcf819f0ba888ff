#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <initializer_list>
#include <map>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "harness.h"
#include "lossless.h"
#include "page_table.h"
#include "reference.h"
#include "registers.h"
#include "report.h"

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
constexpr uint64_t kTableBase = 0x5A00400000ull;
constexpr uint64_t kPageBase = 0x5A00800000ull;
constexpr uint64_t kPageArea = 8 * kXlatePageBytes;

// Virtual bases under two level-1 entries, 4 KiB short of the end of a page, so that tile row 2
// of a 48-texel surface crosses into the next page.
constexpr int kXlateContext = 1;
constexpr uint64_t kNearBase = 0xC12347F000ull;
constexpr uint64_t kFarBase = 0xC13567F000ull;
constexpr uint64_t kReleaseWindow = 16;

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
  uint32_t* store = nullptr;
};

bool in_range(uint64_t address, uint64_t first, uint64_t bytes) { return address >= first && address < first + bytes; }
bool is_walk_read(uint64_t address) { return in_range(address, kTableBase, 3 * kTableBytes); }
bool is_translated_read(uint64_t address) { return in_range(address, kPageBase, kPageArea); }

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
    reference.attach(&tables);
    axi.on_issue = [this](const AxiReadRecord& read) {
      if (trace) {
        std::printf("clock %llu: read 0x%010llx, %u beats\n", static_cast<unsigned long long>(read.issued),
                    static_cast<unsigned long long>(read.addr), read.beats);
      }
      if (in_range(read.addr, kMetaBase, kTableBase - kMetaBase)) {
        meta_reads++;
      } else if (in_range(read.addr, kCodedBase, kMetaBase - kCodedBase) && read.beats < 8) {
        coded_reads++;
      }
      issue(read);
    };
    axi.on_beat = [this](const AxiReadRecord& read, uint32_t beat) {
      if (beat + 1 == read.beats) last_beat(read);
    };
  }

  Bench bench;
  MemoryImage memory;
  PageTables tables{memory};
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

  // reads at the memory port
  std::map<uint64_t, AxiReadRecord> outstanding;
  uint64_t walk_reads = 0;
  uint64_t translated_reads = 0;
  int walks_in_flight = 0;
  int peak_walks = 0;
  std::map<uint64_t, uint64_t> walk_beat_of_page;
  std::map<uint64_t, uint64_t> walk_returned;
  std::map<std::pair<uint64_t, uint64_t>, int> released;
  int peak_released = 0;
  // physical pages given up, with the clock of the B from which no read may reach them
  std::map<uint64_t, uint64_t> retired;
  std::function<void(const LiteOp&, uint64_t)> on_b;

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

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    uint64_t begin = now();
    while (ok() && !done() && now() - begin < limit) step();
    return ok() && done();
  }

  int translated_outstanding() const {
    int count = 0;
    for (const auto& entry : outstanding) count += is_translated_read(entry.second.addr);
    return count;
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

  void read_into(uint32_t addr, uint32_t* store) {
    LiteOp op;
    op.addr = addr;
    op.store = store;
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
  void issue(const AxiReadRecord& read);
  void last_beat(const AxiReadRecord& read);
  void note_translation(const LiteOp& op, const RegisterAccess& access, uint64_t clock);

  bool in_reset_ = true;
  bool offering_ = false;
  Quad offer_;
  bool rsp_ready_ = false;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool ar_done_ = false;
  bool write_started_ = false;
  uint64_t write_start_ = 0;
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
  if (writing && !write_started_) {
    write_started_ = true;
    write_start_ = now();
  }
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
      note_translation(op, access, clock);
      if (d->s_axil_bresp != access.resp) {
        fail("write " + std::to_string(op.addr) + ": BRESP " + std::to_string(d->s_axil_bresp));
      }
      if (on_b) on_b(op, clock);
      lite.pop_front();
      aw_done_ = w_done_ = write_started_ = false;
    } else if (!op.write && d->s_axil_rvalid) {
      uint32_t data = d->s_axil_rdata;
      if (d->s_axil_rresp != 0 || (op.has_expect && (data & op.mask) != (op.expect & op.mask))) {
        char text[96];
        std::snprintf(text, sizeof text, "read 0x%04x: RRESP %u data 0x%08x, expected 0x%08x", op.addr,
                      unsigned(d->s_axil_rresp), data, op.expect & op.mask);
        fail(text);
      }
      if (op.store) *op.store = data;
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

// A setting takes effect, and an invalidation is complete, at the B response. A micro-TLB may
// hold entries walked from the clock the write was started.
void Env::note_translation(const LiteOp& op, const RegisterAccess& access, uint64_t clock) {
  if (!access.invalidates) return;
  uint32_t address = op.addr & 0xFFFC;
  if (address < reg::kContextBase || address >= reg::kContextBase + 32 * kNumContexts) {
    reference.invalidate(access.invalidates, clock, write_start_);
    return;
  }
  int context = (address - reg::kContextBase) / 32;
  reference.set_translation(context, registers.xlate_enable(context), registers.xlate_table(context), clock,
                            write_start_);
  // metadata and walk reads may wait under one ID ahead of a read
  if (registers.xlate_enable(context)) axi.config.allow_id_chain = true;
}

void Env::issue(const AxiReadRecord& read) {
  outstanding[read.serial] = read;
  uint64_t page = read.addr & kXlatePageMask;
  auto gone = retired.find(page);
  if (gone != retired.end() && read.issued >= gone->second) {
    fail("read " + hex(read.addr) + " of a page given up at the B in clock " + std::to_string(gone->second));
  }
  if (is_walk_read(read.addr)) {
    walk_reads++;
    if (read.beats != 1) fail("walk read of " + std::to_string(read.beats) + " beats");
    peak_walks = std::max(peak_walks, ++walks_in_flight);
  }
  if (!is_translated_read(read.addr)) return;
  translated_reads++;
  if (read.beats != 8 || (read.addr & 0xFF)) fail("translated raw tile read not 8 beats at a tile address");

  // tile reads that leave soon after the walk read of their level-2 entry returns
  auto beat = walk_beat_of_page.find(page);
  if (beat == walk_beat_of_page.end()) return;
  auto returned = walk_returned.find(beat->second);
  if (returned == walk_returned.end() || read.issued - returned->second > kReleaseWindow) return;
  peak_released = std::max(peak_released, ++released[{beat->second, returned->second}]);
}

void Env::last_beat(const AxiReadRecord& read) {
  outstanding.erase(read.serial);
  if (!is_walk_read(read.addr)) return;
  walks_in_flight--;
  walk_returned[read.addr] = now();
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

// translated surfaces

constexpr uint32_t kFaultValid = 0x80000000u;

struct Mapping {
  Surface near;
  Surface far;
  uint64_t root = kTableBase;
  uint64_t level2_near = kTableBase + kTableBytes;
  uint64_t level2_far = kTableBase + 2 * kTableBytes;
  // virtual pages: the two of the near surface, then the mapped and the unmapped far page
  uint64_t pages[4] = {};
  uint64_t physical[3] = {};
};

Surface translated_surface(uint32_t slot, uint64_t base) {
  Surface surface;
  surface.slot = slot;
  surface.width = 48;
  surface.height = 32;
  Descriptor& descriptor = surface.descriptor;
  descriptor.enable = true;
  descriptor.texel = 2;
  descriptor.pitch = pitch_of(surface.width);
  descriptor.base = base;
  descriptor.version = 40;
  descriptor.context = kXlateContext;
  return surface;
}

// Two level-2 tables under one root. The far surface's second page stays unmapped, and the
// physical pages are taken out of order.
Mapping build_mapping(Env& env) {
  Mapping map;
  map.near = translated_surface(20, kNearBase);
  map.far = translated_surface(21, kFarBase);
  uint64_t near_page = kNearBase & kXlatePageMask;
  uint64_t far_page = kFarBase & kXlatePageMask;
  uint64_t pages[4] = {near_page, near_page + kXlatePageBytes, far_page, far_page + kXlatePageBytes};
  uint64_t physical[3] = {kPageBase + 3 * kXlatePageBytes, kPageBase + kXlatePageBytes,
                          kPageBase + 5 * kXlatePageBytes};

  uint64_t clock = env.now();
  for (uint64_t table : {map.root, map.level2_near, map.level2_far}) env.tables.clear_table(table, clock);
  env.tables.map_table(map.root, kNearBase, map.level2_near, clock);
  env.tables.map_table(map.root, kFarBase, map.level2_far, clock);
  std::vector<uint8_t> data(kXlatePageBytes);
  for (int i = 0; i < 4; i++) map.pages[i] = pages[i];
  for (int i = 0; i < 3; i++) {
    uint64_t level2 = i < 2 ? map.level2_near : map.level2_far;
    map.physical[i] = physical[i];
    env.tables.map_page(level2, pages[i], physical[i], clock);
    for (auto& byte : data) byte = static_cast<uint8_t>(env.below(256));
    env.memory.write(physical[i], data.size(), data.data());
    env.walk_beat_of_page[physical[i]] = walk_beat(level2_entry_address(level2, pages[i]));
  }
  return map;
}

uint64_t tile_page(const Surface& surface, uint32_t tile_x, uint32_t tile_y) {
  return (surface.descriptor.base + tile_offset(surface.descriptor, tile_x, tile_y)) & kXlatePageMask;
}

using Tile = std::pair<uint32_t, uint32_t>;

// One lane in each of up to four tiles, on a sector chosen at random, so that the L1 can keep
// many tiles in flight with few outstanding sectors.
void tile_quads(Env& env, const Surface& surface, const std::vector<Tile>& tiles) {
  for (size_t first = 0; first < tiles.size(); first += kLanes) {
    Quad quad;
    quad.slot = surface.slot;
    for (size_t lane = 0; lane < kLanes && first + lane < tiles.size(); lane++) {
      quad.lane_valid |= 1u << lane;
      quad.x[lane] = static_cast<uint16_t>(tiles[first + lane].first * 8 + env.below(8));
      quad.y[lane] = static_cast<uint16_t>(tiles[first + lane].second * 8 + env.below(8));
    }
    env.quads.push_back(quad);
  }
}

// the 24 tiles of a translated surface in random order, or the first count of them
std::vector<Tile> some_tiles(Env& env, size_t count = 24) {
  std::vector<Tile> tiles;
  for (uint32_t tile_y = 0; tile_y < 4; tile_y++) {
    for (uint32_t tile_x = 0; tile_x < 6; tile_x++) tiles.push_back({tile_x, tile_y});
  }
  for (size_t i = tiles.size(); i > 1; i--) std::swap(tiles[i - 1], tiles[env.below(uint32_t(i))]);
  tiles.resize(std::min(count, tiles.size()));
  return tiles;
}

// a 2x2 footprint on tiles 3 and 4 of tile row 2, which lie on either side of a page boundary
Quad crossing_quad(const Surface& surface) {
  Quad quad;
  quad.slot = surface.slot;
  quad.lane_valid = 0xF;
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = static_cast<uint16_t>(31 + (lane & 1));
    quad.y[lane] = static_cast<uint16_t>(17 + (lane >> 1));
  }
  return quad;
}

Quad random_quad(Env& env, const Surface& surface) {
  Quad quad;
  quad.slot = surface.slot;
  quad.lane_valid = 0xF;
  uint32_t u = env.below(surface.width - 1);
  uint32_t v = env.below(surface.height - 1);
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = static_cast<uint16_t>(u + (lane & 1));
    quad.y[lane] = static_cast<uint16_t>(v + (lane >> 1));
  }
  return quad;
}

struct WalkCount {
  uint32_t walks = 0;
  uint32_t faults = 0;
  uint64_t walk_reads = 0;
  uint64_t tile_reads = 0;
  uint64_t clock = 0;
};

// The counts stay far below 2^32, so the low words are enough.
bool count_walks(Env& env, WalkCount* count) {
  env.read_into(reg::stat(kXlateContext, kXlateWalks), &count->walks);
  env.read_into(reg::stat(kXlateContext, kXlateFaults), &count->faults);
  bool done = env.drain();
  count->walk_reads = env.walk_reads;
  count->tile_reads = env.translated_reads;
  count->clock = env.now();
  return done;
}

void expect(bool condition, const std::string& what, std::string* why) {
  if (!condition && why->empty()) *why = what;
}

// walks of a phase against the walk reads seen at the memory port
WalkCount phase_walks(const WalkCount& before, const WalkCount& after, const char* phase, std::string* why) {
  WalkCount delta;
  delta.walks = after.walks - before.walks;
  delta.faults = after.faults - before.faults;
  delta.walk_reads = after.walk_reads - before.walk_reads;
  delta.tile_reads = after.tile_reads - before.tile_reads;
  std::printf("%s: %llu clocks, %u walks, %llu walk reads, %u faults, %llu translated tile reads\n", phase,
              static_cast<unsigned long long>(after.clock - before.clock), delta.walks,
              static_cast<unsigned long long>(delta.walk_reads), delta.faults,
              static_cast<unsigned long long>(delta.tile_reads));
  std::string label = std::string(phase) + ": ";
  expect(delta.walk_reads <= 2 * uint64_t(delta.walks),
         label + std::to_string(delta.walk_reads) + " walk reads for " + std::to_string(delta.walks) + " walks", why);
  expect(delta.faults <= delta.walks,
         label + std::to_string(delta.faults) + " faults for " + std::to_string(delta.walks) + " walks", why);
  return delta;
}

bool commit_all(Env& env, std::initializer_list<Surface*> surfaces) {
  for (Surface* surface : surfaces) {
    surface->descriptor.version = (surface->descriptor.version + 1) & 0xFF;
    env.commit(*surface);
  }
  return env.drain();
}

// Context 1 translates through the tables of build_mapping while context 0 reads the raw
// surface untranslated beside it.
bool translated_traffic(Env& env, Surface& raw, std::string* why) {
  Mapping map = build_mapping(env);
  env.write(reg::context(kXlateContext, reg::kXlateHi), static_cast<uint32_t>(map.root >> 32) & 0xFF);
  env.write(reg::context(kXlateContext, reg::kXlate), (static_cast<uint32_t>(map.root) & 0xFFFFF000u) | 1);
  for (Surface* surface : {&map.near, &map.far}) env.commit(*surface);
  if (!commit_all(env, {&raw})) return false;
  WalkCount start;
  if (!count_walks(env, &start)) return false;

  // Misses. The first quad of each surface holds a tile of each of its pages, so both walk
  // slots fill at once and the far pages wait for one. Only two tiles of the unmapped page are
  // read, because each of its misses walks again.
  std::vector<Tile> near_tiles = some_tiles(env);
  std::vector<Tile> far_tiles;
  for (const Tile& tile : some_tiles(env)) {
    if (tile_page(map.far, tile.first, tile.second) == map.pages[2]) far_tiles.push_back(tile);
  }
  env.peak_walks = 0;
  env.peak_released = 0;
  tile_quads(env, map.near, {{0, 0}, {4, 2}, {1, 0}, {5, 2}});
  tile_quads(env, map.far, {{0, 0}, {4, 2}, {1, 0}, {5, 3}});
  env.quads.push_back(crossing_quad(map.near));
  env.quads.push_back(crossing_quad(map.far));
  tile_quads(env, map.near, near_tiles);
  env.quads.push_back(random_quad(env, raw));
  tile_quads(env, map.far, far_tiles);
  env.quads.push_back(random_quad(env, raw));
  if (!env.drain()) return false;
  WalkCount misses;
  if (!count_walks(env, &misses)) return false;
  WalkCount delta = phase_walks(start, misses, "translated misses", why);
  std::printf("translated misses: at most %d walk reads in flight, at most %d tile reads released by one walk read\n",
              env.peak_walks, env.peak_released);
  expect(delta.walks >= 4, std::to_string(delta.walks) + " walks for four pages never walked before", why);
  expect(delta.walk_reads >= delta.walks,
         std::to_string(delta.walk_reads) + " walk reads for " + std::to_string(delta.walks) + " walks", why);
  expect(delta.faults >= 1, "no fault counted for the unmapped page", why);
  expect(env.peak_walks <= 2, std::to_string(env.peak_walks) + " walk reads of one context in flight", why);
  expect(env.peak_walks == 2, "the two walk slots of the context were never busy together", why);
  expect(env.peak_released >= 2, "no walk read released more than one tile read", why);

  // hits: new versions miss the L2 on pages whose translations are held
  if (!commit_all(env, {&map.near, &map.far, &raw})) return false;
  env.peak_walks = 0;
  tile_quads(env, map.near, some_tiles(env, 12));
  tile_quads(env, map.far, {{0, 0}, {1, 0}, {0, 1}, {1, 1}});
  env.quads.push_back(random_quad(env, raw));
  if (!env.drain()) return false;
  WalkCount hits;
  if (!count_walks(env, &hits)) return false;
  delta = phase_walks(misses, hits, "translated hits", why);
  expect(delta.walks == 0 && delta.walk_reads == 0,
         std::to_string(delta.walks) + " walks on pages whose translations are held", why);
  expect(delta.tile_reads > 0, "no translated tile read on held pages", why);

  // XLATE_INVAL while translated reads are in flight, after the second near page moved to a
  // copy of itself; reads that wait for the unmapped page walk again after the write
  if (!commit_all(env, {&map.near, &raw})) return false;
  tile_quads(env, map.near, some_tiles(env, 16));
  env.quads.push_back(random_quad(env, raw));
  tile_quads(env, map.far, {{4, 2}, {5, 3}});
  env.run_until([&] { return env.translated_outstanding() >= 3; }, 600);
  if (!env.ok()) return false;
  int in_flight = env.translated_outstanding();

  uint64_t old_page = map.physical[1];
  uint64_t copy = kPageBase + 7 * kXlatePageBytes;
  std::vector<uint8_t> contents(kXlatePageBytes);
  env.memory.read(old_page, contents.size(), contents.data());
  env.memory.write(copy, contents.size(), contents.data());
  env.tables.map_page(map.level2_near, map.pages[1], copy, env.now());
  env.walk_beat_of_page[copy] = env.walk_beat_of_page[old_page];

  uint64_t issued = env.now();
  uint64_t answer = 0;
  env.on_b = [&](const LiteOp& op, uint64_t clock) {
    if ((op.addr & 0xFFFC) != reg::kXlateInval) return;
    answer = clock;
    for (const auto& entry : env.outstanding) {
      const AxiReadRecord& read = entry.second;
      if ((read.addr & kXlatePageMask) == old_page) {
        env.fail("read " + hex(read.addr) + " of the page given up still outstanding at the B of XLATE_INVAL");
      } else if (is_translated_read(read.addr) && read.issued < issued) {
        env.fail("translated read " + hex(read.addr) + " issued in clock " + std::to_string(read.issued) +
                 " still outstanding at the B of XLATE_INVAL");
      }
    }
    env.retired[old_page] = clock;
  };
  env.write(reg::kXlateInval, (1u << kXlateContext) | 1u);
  bool drained = env.drain();
  env.on_b = nullptr;
  if (!drained) return false;
  WalkCount invalidated;
  if (!count_walks(env, &invalidated)) return false;
  std::printf("XLATE_INVAL with %d translated tile reads in flight, B after %llu clocks\n", in_flight,
              static_cast<unsigned long long>(answer - issued));
  delta = phase_walks(hits, invalidated, "invalidation", why);
  expect(in_flight >= 3, "fewer than three translated tile reads in flight at XLATE_INVAL", why);
  expect(answer > 0, "no B for XLATE_INVAL", why);
  expect(delta.walks >= 1 && delta.faults >= 1, "the unmapped page was not walked again after XLATE_INVAL", why);

  // the first fault stays recorded, and the context without translation never walked
  uint32_t fault = kFaultValid | uint32_t(kFaultLevel2) << 28 | uint32_t(kXlateContext) << 24 |
                   uint32_t((map.pages[3] >> 16) & 0xFFFFFF);
  env.read(reg::kXlateFault, fault);
  env.read(reg::stat(0, kXlateWalks), 0);
  return env.drain() && why->empty();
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

  // translated traffic beside untranslated
  uint64_t start = env.now();
  before = env.answered;
  std::string reason;
  bool translated = translated_traffic(env, raw, &reason);
  std::printf("translated traffic: %llu clocks, %llu quads\n", static_cast<unsigned long long>(env.now() - start),
              static_cast<unsigned long long>(env.answered - before));
  passed = passed && translated;
  tally.record("translated", env.ok() && translated, env.error.empty() ? reason : env.error);

  // only the early quad and the unmapped page may have raised errors
  env.read(reg::kErrStatus, (1u << kErrSlotDisabled) | (1u << kErrXlate));
  env.drain();
  tally.record("errors", env.ok(), env.error);
  std::printf("%llu clocks, %llu quads answered\n", static_cast<unsigned long long>(env.now()),
              static_cast<unsigned long long>(env.answered));
  if (env.vectors.is_open()) {
    tally.record("record", env.vectors.close(passed && env.ok()), std::string("cannot write ") + record);
  }
  return tally.finish();
}
