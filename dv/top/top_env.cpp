#include "top_env.h"

#include <algorithm>
#include <cstdio>
#include <cstring>

namespace top {

TopEnv::TopEnv(uint32_t seed) : bench(seed) {
  for (int p = 0; p < kSlices; p++) {
    memories.emplace_back(new AxiMemory(memory, seed * 16 + p + 1, "memory port " + std::to_string(p)));
    AxiMemory& model = *memories.back();
    model.on_issue = [this, p](const AxiReadRecord& read) { check_read(p, read); };
    model.on_beat = [this, p](const AxiReadRecord& read, uint32_t beat) {
      const Region* region = region_of(read.addr);
      if (region) counts.fill_beats[region->context]++;
      if (beat + 1 == read.beats) {
        auto owner = port_reads_[p].by_id.find(read.id);
        if (owner != port_reads_[p].by_id.end()) {
          auto entry = owner->second.find(read.serial);
          if (entry != owner->second.end()) {
            note_last_beat(p, read.serial, entry->second.context);
            owner->second.erase(entry);
          }
          if (owner->second.empty()) port_reads_[p].by_id.erase(owner);
        }
      }
      progress_clock_ = now();
    };
    reference.watch(&model);
  }
  reference.attach(&tables);
  next_base_ = 0x5A00000000ull + uint64_t(seed % 16) * 0x10000000ull;
  next_virtual_ = 0xC000000000ull + uint64_t(seed % 16) * 0x100000000ull;
}

void TopEnv::fail(const std::string& what) {
  if (error.empty()) error = "clock " + std::to_string(now()) + ": " + what;
}

// lifecycle

bool TopEnv::start(int reset_clocks, bool hold_access) {
  begin_reset();
  for (int i = 0; i < reset_clocks; i++) step();
  release(hold_access);
  return wait_init();
}

void TopEnv::begin_reset() {
  in_reset_ = true;
  reset_edges_ = 0;
  initialized_ = false;
  for (auto& client : port) client.clear();
  axil.clear();
  for (auto& model : memories) model->reset();
  for (auto& reads : port_reads_) reads = PortReads();
  for (auto& clock : context_last_beat_) clock = 0;
  drain_waits_.clear();
  coded_reads = CodedReads();
  registers.reset();
  cap_now_ = cap_next_ = registers.beat_cap();
  cap_switch_ = 0;
  for (auto& model : memories) model->config.beat_cap = cap_now_;
}

void TopEnv::release(bool hold_access) {
  in_reset_ = false;
  release_clock = now();
  reference.reset(now());
  if (!hold_access) return;

  // accesses offered from the first clock after reset, so they meet the end of the walk
  for (int k = 0; k < kPorts; k++) {
    Quad quad;
    quad.slot = 1 + 37 * k;
    quad.lane_valid = 0xF;
    for (int lane = 0; lane < kLanes; lane++) {
      quad.x[lane] = static_cast<uint16_t>(below(64));
      quad.y[lane] = static_cast<uint16_t>(below(64));
    }
    port[k].offering = true;
    port[k].offer.quad = quad;
    port[k].offer.tag = -1;
  }
  held_delay_ = axil.max_delay;
  axil.max_delay = 0;
  queue_write(reg::slot(1, kWordVersion), 3);
  queue_read(reg::kId);
}

bool TopEnv::wait_init() {
  bool done = run([this] { return initialized_; }, kInitLimit + 64, "init walk");
  if (held_delay_ >= 0) axil.max_delay = held_delay_;
  held_delay_ = -1;
  return done;
}

void TopEnv::step() {
  uint64_t clock = now();
  if (cap_switch_ && clock >= cap_switch_) {
    cap_now_ = cap_next_;
    cap_switch_ = 0;
    for (auto& model : memories) model->config.beat_cap = cap_now_;
  }

  drive();
  bench.settle();
  if (initialized_ && !in_reset_ && clock % 97 == 0) probe_combinational();
  observe(clock);
  if (!bench.tick()) fail("assertion failed in a bound checker");
  if (in_reset_) reset_edges_++;

  if (!in_reset_ && initialized_ && clock - progress_clock_ > watchdog_limit && !idle()) {
    fail("watchdog: no progress for " + std::to_string(watchdog_limit) + " clocks");
  }
}

bool TopEnv::run(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t begin = now();
  while (ok()) {
    if (done()) return true;
    if (now() - begin > limit) {
      fail(what + " not finished within " + std::to_string(limit) + " clocks");
      return false;
    }
    step();
  }
  return false;
}

bool TopEnv::idle() const {
  for (const auto& client : port) {
    if (client.busy()) return false;
  }
  for (const auto& model : memories) {
    if (!model->idle()) return false;
  }
  return axil.idle();
}

bool TopEnv::drain(uint64_t limit) {
  progress_clock_ = now();
  return run([this] { return idle(); }, limit, "drain");
}

void TopEnv::idle_clocks(int clocks) {
  for (int i = 0; i < clocks && ok(); i++) step();
}

uint64_t TopEnv::total_answered() const {
  uint64_t total = 0;
  for (const auto& client : port) total += client.answered;
  return total;
}

// stimulus

void TopEnv::drive() {
  Vdut* d = dut();
  d->rst_n = in_reset_ ? 0 : 1;

  uint32_t valid = 0;
  uint32_t ready = 0;
  for (int k = 0; k < kPorts; k++) {
    TextureClient& client = port[k];
    if (!in_reset_ && !client.offering && !client.queue.empty() && chance(client.valid_rate)) {
      client.offering = true;
      client.offer = client.queue.front();
      client.queue.pop_front();
    }
    if (client.offering) {
      const Quad& quad = client.offer.quad;
      valid |= 1u << k;
      set_field(d->s_tex_req_slot, 10 * k, 10, quad.slot);
      set_field(d->s_tex_req_lane_valid, 4 * k, 4, quad.lane_valid);
      uint64_t x = 0;
      uint64_t y = 0;
      for (int lane = 0; lane < kLanes; lane++) {
        x |= uint64_t(quad.x[lane]) << (16 * lane);
        y |= uint64_t(quad.y[lane]) << (16 * lane);
      }
      set_field(d->s_tex_req_x, 64 * k, 64, x);
      set_field(d->s_tex_req_y, 64 * k, 64, y);
    } else if (!in_reset_) {
      set_field(d->s_tex_req_slot, 10 * k, 10, random_word());
      set_field(d->s_tex_req_lane_valid, 4 * k, 4, random_word());
      set_field(d->s_tex_req_x, 64 * k, 32, random_word());
      set_field(d->s_tex_req_y, 64 * k + 32, 32, random_word());
    }
    client.ready = !in_reset_ && chance(client.ready_rate);
    if (client.ready) ready |= 1u << k;
  }
  d->s_tex_req_valid = static_cast<uint8_t>(valid);
  d->m_tex_rsp_ready = static_cast<uint8_t>(ready);

  // configuration port
  bool aw_valid = false;
  bool w_valid = false;
  bool ar_valid = false;
  if (!in_reset_) {
    if (!axil.write_busy && !axil.writes.empty()) {
      axil.write_op = axil.writes.front();
      axil.writes.pop_front();
      axil.write_busy = true;
      axil.write_start = now();
      axil.aw_wait = static_cast<int>(below(axil.max_delay + 1));
      axil.w_wait = static_cast<int>(below(axil.max_delay + 1));
      axil.aw_done = axil.w_done = axil.b_seen = false;
    }
    if (axil.write_busy) {
      aw_valid = !axil.aw_done && axil.aw_wait == 0;
      w_valid = !axil.w_done && axil.w_wait == 0;
      if (axil.aw_wait > 0) axil.aw_wait--;
      if (axil.w_wait > 0) axil.w_wait--;
    }
    if (!axil.read_busy && !axil.reads.empty()) {
      axil.read_op = axil.reads.front();
      axil.reads.pop_front();
      axil.read_busy = true;
      axil.ar_wait = static_cast<int>(below(axil.max_delay + 1));
      axil.ar_done = false;
    }
    if (axil.read_busy) {
      ar_valid = !axil.ar_done && axil.ar_wait == 0;
      if (axil.ar_wait > 0) axil.ar_wait--;
    }
    axil.b_ready = chance(axil.b_ready_rate);
    axil.r_ready = chance(axil.r_ready_rate);
  } else {
    axil.b_ready = axil.r_ready = false;
  }
  d->s_axil_awvalid = aw_valid;
  d->s_axil_awaddr = static_cast<uint16_t>(aw_valid ? axil.write_op.addr : random_word());
  d->s_axil_awprot = static_cast<uint8_t>(random_word() & 7);
  d->s_axil_wvalid = w_valid;
  d->s_axil_wdata = w_valid ? axil.write_op.data : random_word();
  d->s_axil_wstrb = static_cast<uint8_t>((w_valid ? axil.write_op.strb : random_word()) & 0xF);
  d->s_axil_bready = axil.b_ready;
  d->s_axil_arvalid = ar_valid;
  d->s_axil_araddr = static_cast<uint16_t>(ar_valid ? axil.read_op.addr : random_word());
  d->s_axil_arprot = static_cast<uint8_t>(random_word() & 7);
  d->s_axil_rready = axil.r_ready;
  if (axil_drive && !in_reset_) axil_drive(d);

  // memory ports
  uint32_t r_valid = 0;
  uint32_t r_last = 0;
  uint32_t ar_ready = 0;
  for (int p = 0; p < kSlices; p++) {
    const AxiMemory& model = *memories[p];
    const AxiR& beat = model.r();
    bool active = !in_reset_ && beat.valid;
    if (active) r_valid |= 1u << p;
    if (active && beat.last) r_last |= 1u << p;
    if (!in_reset_ && model.ar_ready()) ar_ready |= 1u << p;
    set_field(d->m_axi_rid, 6 * p, 6, active ? beat.id : random_word());
    set_field(d->m_axi_rresp, 2 * p, 2, active ? beat.resp : random_word());
    for (int word = 0; word < kBeatWords; word++) {
      d->m_axi_rdata[p * kBeatWords + word] = active ? beat.data[word] : 0xDEADBEEFu;
    }
  }
  d->m_axi_rvalid = static_cast<uint8_t>(r_valid);
  d->m_axi_rlast = static_cast<uint8_t>(r_last);
  d->m_axi_arready = static_cast<uint8_t>(ar_ready);
}

// checks

void TopEnv::check_quiet(uint64_t clock) {
  Vdut* d = dut();
  bool quiet = !d->s_tex_req_ready && !d->m_tex_rsp_valid && !d->s_axil_awready && !d->s_axil_wready &&
               !d->s_axil_bvalid && !d->s_axil_arready && !d->s_axil_rvalid && !d->m_axi_arvalid &&
               !d->m_axi_rready && !d->irq;
  if (!quiet) fail("a valid, ready or irq output is high in reset (clock " + std::to_string(clock) + ")");
}

// A ready output must not follow the valid input of its channel, nor a valid output the
// ready input, within one clock. Each input is flipped alone and the settled output compared.
void TopEnv::probe_combinational() {
  Vdut* d = dut();
  struct Probe {
    const char* what;
    std::function<void()> flip;
    std::function<uint32_t()> output;
  };
  const Probe probes[] = {
      {"s_tex_req_ready on s_tex_req_valid", [d] { d->s_tex_req_valid ^= 0xFF; }, [d] { return uint32_t(d->s_tex_req_ready); }},
      {"s_axil_awready on s_axil_awvalid", [d] { d->s_axil_awvalid ^= 1; }, [d] { return uint32_t(d->s_axil_awready); }},
      {"s_axil_wready on s_axil_wvalid", [d] { d->s_axil_wvalid ^= 1; }, [d] { return uint32_t(d->s_axil_wready); }},
      {"s_axil_arready on s_axil_arvalid", [d] { d->s_axil_arvalid ^= 1; }, [d] { return uint32_t(d->s_axil_arready); }},
      {"m_axi_rready on m_axi_rvalid", [d] { d->m_axi_rvalid ^= 0xF; }, [d] { return uint32_t(d->m_axi_rready); }},
      {"m_tex_rsp_valid on m_tex_rsp_ready", [d] { d->m_tex_rsp_ready ^= 0xFF; }, [d] { return uint32_t(d->m_tex_rsp_valid); }},
      {"s_axil_bvalid on s_axil_bready", [d] { d->s_axil_bready ^= 1; }, [d] { return uint32_t(d->s_axil_bvalid); }},
      {"s_axil_rvalid on s_axil_rready", [d] { d->s_axil_rready ^= 1; }, [d] { return uint32_t(d->s_axil_rvalid); }},
      {"m_axi_arvalid on m_axi_arready", [d] { d->m_axi_arready ^= 0xF; }, [d] { return uint32_t(d->m_axi_arvalid); }},
  };
  for (const Probe& probe : probes) {
    uint32_t before = probe.output();
    probe.flip();
    bench.settle();
    uint32_t after = probe.output();
    probe.flip();
    bench.settle();
    if (before != after) fail(std::string("combinational path: ") + probe.what);
  }
}

void TopEnv::observe(uint64_t clock) {
  Vdut* d = dut();
  if (in_reset_) {
    if (reset_edges_ > 0) check_quiet(clock);
    return;
  }

  if (!initialized_) {
    bool any_ready = d->s_tex_req_ready || d->s_axil_awready || d->s_axil_wready || d->s_axil_arready;
    if (!any_ready) {
      if (d->m_tex_rsp_valid || d->s_axil_bvalid || d->s_axil_rvalid || d->m_axi_arvalid) {
        fail("an output is valid during the init walk");
      }
      if (clock - release_clock > kInitLimit + 1) {
        fail("no port ready " + std::to_string(kInitLimit) + " clocks after reset");
      }
      observe_memory(clock);
      return;
    }
    initialized_ = true;
    init_clock = clock;
    progress_clock_ = clock;
  }

  if (d->m_axi_rready != 0xF) fail("m_axi_rready low after the init walk");
  observe_texture(clock);
  if (axil_observe) {
    axil_observe(d, clock);
  } else {
    observe_axil(clock);
  }
  observe_memory(clock);
}

void TopEnv::observe_texture(uint64_t clock) {
  Vdut* d = dut();
  uint32_t valid = d->s_tex_req_valid;
  uint32_t ready = d->s_tex_req_ready;
  uint32_t response_valid = d->m_tex_rsp_valid;

  for (int k = 0; k < kPorts; k++) {
    TextureClient& client = port[k];
    if (((valid & ready) >> k) & 1) {
      Pending pending;
      pending.quad = client.offer.quad;
      pending.tag = client.offer.tag;
      pending.accepted = clock;
      pending.serial = serial_++;
      client.inflight.push_back(pending);
      client.offering = false;
      client.accepted++;
      client.first_accept = std::min(client.first_accept, clock);
      client.last_accept = clock;
      progress_clock_ = clock;
    }

    if (!((response_valid >> k) & 1)) {
      if (client.held) fail("port " + std::to_string(k) + ": response withdrawn before it was taken");
      client.held = false;
      continue;
    }

    if (!client.held) client.presented = clock;
    QuadResponse response;
    response.lane_valid = static_cast<uint8_t>(field(d->m_tex_rsp_lane_valid, 4 * k, 4));
    response.lane_error = static_cast<uint8_t>(field(d->m_tex_rsp_lane_error, 4 * k, 4));
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t words[kSectorBytes / 4];
      for (int word = 0; word < kSectorBytes / 4; word++) {
        words[word] = d->m_tex_rsp_data[k * (kLanes * kLaneBits / 32) + lane * (kLaneBits / 32) + word];
      }
      std::memcpy(response.data[lane], words, kSectorBytes);
    }
    if (client.held && std::memcmp(&response, &client.held_response, sizeof response) != 0) {
      fail("port " + std::to_string(k) + ": response changed while it waited for ready");
    }
    if (!client.ready) {
      client.held = true;
      client.held_response = response;
      continue;
    }

    client.held = false;
    progress_clock_ = clock;
    if (client.inflight.empty()) {
      fail("port " + std::to_string(k) + ": response without an accepted quad");
      continue;
    }
    Pending pending = client.inflight.front();
    client.inflight.pop_front();
    client.answered++;
    std::string why;
    if (!reference.check(pending.quad, pending.accepted, clock, response, &why, nullptr, k)) {
      fail("port " + std::to_string(k) + " quad accepted at " + std::to_string(pending.accepted) + ": " + why);
    } else if (extra_check && !extra_check(k, pending, response, &why)) {
      fail("port " + std::to_string(k) + " quad accepted at " + std::to_string(pending.accepted) + ": " + why);
    }
    if (on_answer) on_answer(k, pending, response, clock);
  }
}

void TopEnv::observe_axil(uint64_t clock) {
  Vdut* d = dut();

  if (d->s_axil_bvalid) {
    if (!axil.write_busy || !axil.aw_done || !axil.w_done) {
      fail("B response without a complete write");
    } else {
      if (!axil.b_seen) {
        axil.b_seen = true;
        axil.b_first = clock;
        axil.write_expect = registers.write(axil.write_op.addr, axil.write_op.data, axil.write_op.strb);
        const RegisterAccess& access = axil.write_expect;
        if (access.commit && !reference.commit(access.slot, access.descriptor, clock)) {
          fail("commit of slot " + std::to_string(access.slot) + " recorded out of clock order");
        }
        if ((axil.write_op.addr & 0xFFFC) == reg::kBeatCap && !access.config_error) {
          note_cap(registers.beat_cap(), clock);
        }
        note_translation(access, clock);
        if (drain_bound && access.invalidates) open_drain(access.invalidates, clock);
        if (on_b) on_b(axil.write_op, clock);
      }
      if (axil.b_ready) {
        uint32_t resp = d->s_axil_bresp;
        const RegisterAccess& access = axil.write_expect;
        if (axil.write_op.check && !access.any_response && resp != access.resp) {
          fail("write " + hex(axil.write_op.addr) + " data " + hex(axil.write_op.data) + " strobe " +
               hex(axil.write_op.strb) + ": BRESP " + std::to_string(resp) + ", expected " +
               std::to_string(access.resp));
        }
        axil.write_busy = false;
        progress_clock_ = clock;
        AxilOp finished = axil.write_op;
        if (finished.done) finished.done(resp, 0);
      }
    }
  }
  if (d->s_axil_awvalid && d->s_axil_awready) {
    axil.aw_done = true;
    axil.aw_clock = clock;
  }
  if (d->s_axil_wvalid && d->s_axil_wready) {
    axil.w_done = true;
    axil.w_clock = clock;
  }

  if (d->s_axil_rvalid) {
    if (!axil.read_busy || !axil.ar_done) {
      fail("R response without a read");
    } else if (axil.r_ready) {
      uint32_t resp = d->s_axil_rresp;
      uint32_t data = d->s_axil_rdata;
      RegisterAccess expect = registers.read(axil.read_op.addr);

      // a write in flight with the read may land on either side of it
      std::vector<RegisterAccess> options = {expect, axil.read_early};
      if (axil.write_busy && !axil.b_seen) {
        RegisterModel ahead = registers;
        ahead.write(axil.write_op.addr, axil.write_op.data, axil.write_op.strb);
        options.push_back(ahead.read(axil.read_op.addr));
      }
      bool matched = !axil.read_op.check;
      for (const RegisterAccess& option : options) {
        bool data_ok = resp == 2 ? data == 0 : !option.data_known || data == option.data;
        matched |= option.any_response || (resp == option.resp && data_ok);
      }
      if (!matched) {
        fail("read " + hex(axil.read_op.addr) + ": RRESP " + std::to_string(resp) + " data " + hex(data) +
             ", expected RRESP " + std::to_string(expect.resp) +
             (expect.data_known ? " data " + hex(expect.data) : std::string()));
      }
      axil.read_busy = false;
      progress_clock_ = clock;
      AxilOp finished = axil.read_op;
      if (finished.done) finished.done(resp, data);
    }
  }
  if (d->s_axil_arvalid && d->s_axil_arready) {
    axil.ar_done = true;
    axil.read_early = registers.read(axil.read_op.addr);
  }
}

void TopEnv::observe_memory(uint64_t clock) {
  Vdut* d = dut();
  for (int p = 0; p < kSlices; p++) {
    AxiAr ar;
    ar.valid = (d->m_axi_arvalid >> p) & 1;
    ar.id = static_cast<uint32_t>(field(d->m_axi_arid, 6 * p, 6));
    ar.addr = field(d->m_axi_araddr, 40 * p, 40);
    ar.len = static_cast<uint32_t>(field(d->m_axi_arlen, 8 * p, 8));
    ar.size = static_cast<uint32_t>(field(d->m_axi_arsize, 3 * p, 3));
    ar.burst = static_cast<uint32_t>(field(d->m_axi_arburst, 2 * p, 2));
    ar.cache = static_cast<uint32_t>(field(d->m_axi_arcache, 4 * p, 4));
    ar.prot = static_cast<uint32_t>(field(d->m_axi_arprot, 3 * p, 3));
    bool r_ready = (d->m_axi_rready >> p) & 1;
    memories[p]->clock(clock, ar, r_ready);
    if (!memories[p]->violation().empty()) fail(memories[p]->violation());
  }
}

// A translation setting takes effect, and an invalidation is complete, at the B response. A
// micro-TLB may hold entries walked from the clock the write was started.
void TopEnv::note_translation(const RegisterAccess& access, uint64_t clock) {
  if (!access.invalidates) return;
  uint32_t address = axil.write_op.addr & 0xFFFC;
  bool setting = address >= reg::kContextBase && address < reg::kContextBase + 32 * kNumContexts;
  if (!setting) {
    reference.invalidate(access.invalidates, clock, axil.write_start);
    return;
  }
  int context = (address - reg::kContextBase) / 32;
  reference.set_translation(context, registers.xlate_enable(context), registers.xlate_table(context), clock,
                            axil.write_start);
  // metadata and walk reads may wait under one ID ahead of a read
  if (registers.xlate_enable(context)) {
    for (auto& model : memories) model->config.allow_id_chain = true;
  }
}

// drain bound of invalidating writes

// The control block executes a write in the clock after its last transfer, which the ports do
// not show, so E is taken at that transfer. Every read of a named context accepted before B
// counts toward T, also an untranslated read or one issued after the write, so T can only be
// later than the last beat of the reads that B waits for.
void TopEnv::open_drain(uint32_t mask, uint64_t clock) {
  DrainWait wait;
  wait.address = axil.write_op.addr & 0xFFFC;
  wait.mask = mask;
  wait.executed = std::max(axil.aw_clock, axil.w_clock);
  wait.response = clock;
  for (int c = 0; c < kNumContexts; c++) {
    if ((mask >> c) & 1) wait.last_beat = std::max(wait.last_beat, context_last_beat_[c]);
  }
  for (int p = 0; p < kSlices; p++) {
    for (const auto& id : port_reads_[p].by_id) {
      for (const auto& entry : id.second) {
        if (((mask >> entry.second.context) & 1) && entry.second.issued < clock) wait.reads.insert({p, entry.first});
      }
    }
  }
  if (wait.reads.empty()) {
    close_drain(wait);
  } else {
    drain_waits_.push_back(wait);
  }
}

void TopEnv::note_last_beat(int slice, uint64_t serial, int context) {
  uint64_t clock = now();
  context_last_beat_[context] = clock;
  for (auto wait = drain_waits_.begin(); wait != drain_waits_.end();) {
    if (wait->reads.erase({slice, serial})) {
      wait->last_beat = std::max(wait->last_beat, clock);
      if (wait->reads.empty()) {
        close_drain(*wait);
        wait = drain_waits_.erase(wait);
        continue;
      }
    }
    ++wait;
  }
}

void TopEnv::close_drain(const DrainWait& wait) {
  uint64_t start = std::max(wait.executed + 2, wait.last_beat);
  int64_t delay = int64_t(wait.response) - int64_t(start);
  drain_writes++;
  if (wait.last_beat > wait.executed + 2) drain_waited++;
  drain_delay_max = std::max(drain_delay_max, delay);
  if (wait.response > start + kXlateDrainExtra) {
    fail("write " + hex(wait.address) + " invalidating contexts " + hex(wait.mask) + " with its last transfer at " +
         std::to_string(wait.executed) + " and the last beat of a named context at " +
         std::to_string(wait.last_beat) + ": B at " + std::to_string(wait.response) + ", expected by " +
         std::to_string(start + kXlateDrainExtra));
  }
}

void TopEnv::note_cap(uint32_t cap, uint64_t clock) {
  cap_next_ = cap;
  cap_switch_ = clock + 9;
  for (auto& model : memories) model->config.beat_cap = std::max(cap_now_, cap);
}

void TopEnv::check_read(int slice, const AxiReadRecord& read) {
  const Region* region = region_of(read.addr);
  std::string what = "memory port " + std::to_string(slice) + " read " + hex(read.addr) + " of " +
                     std::to_string(read.beats) + " beats";
  PortReads& reads = port_reads_[slice];
  if (!region) {
    fail(what + " outside every surface and metadata area");
    return;
  }
  if (region->retired) {
    fail(what + ": a surface that no request since the last reset names");
    return;
  }
  check_id_owner(slice, read, region->context, region->kind == kPageTable, what);
  if (region->kind == kPageTable) {
    if (read.beats != 1) fail(what + ": a walk read is one beat");
    return;
  }
  if (region->kind == kMetadata) {
    if (read.beats != 1) fail(what + ": a metadata read is one beat");
    reads.metadata_issued[read.addr] = read.issued;
    reads.last_by_id[read.id] = read;
    return;
  }

  // slices and metadata are chosen by the virtual tile address
  uint64_t tile = region->virtual_first + (read.addr - region->first);
  if (read.addr & 0xFF) fail(what + ": a tile read starts at the tile address");
  if (region->kind == kRawData && read.beats != 8) fail(what + ": a raw tile is read as 8 beats");
  if (slice_of(tile) != uint32_t(slice)) {
    fail(what + ": the tile belongs to slice " + std::to_string(slice_of(tile)));
  }
  if (region->kind == kCodedData) check_coded_read(slice, read, *region, what);
  reads.last_by_id[read.id] = read;
}

// A walk read uses the ID of the entry that started the walk, which keeps it until the walk
// read has returned. A read of another context under that ID meanwhile means the ID was given
// to a new entry, whose data the walk beat could then land in.
void TopEnv::check_id_owner(int slice, const AxiReadRecord& read, int context, bool walk, const std::string& what) {
  auto& outstanding = port_reads_[slice].by_id[read.id];
  for (const auto& entry : outstanding) {
    int other_context = entry.second.context;
    bool other_walk = entry.second.walk;
    if ((walk || other_walk) && other_context != context) {
      fail(what + " of context " + std::to_string(context) + " under ID " + std::to_string(read.id) + " while a " +
           (other_walk ? "walk read" : "read") + " of context " + std::to_string(other_context) +
           " under that ID is outstanding");
    }
  }
  outstanding[read.serial] = {context, walk, read.issued};
}

void TopEnv::check_coded_read(int slice, const AxiReadRecord& read, const Region& region, const std::string& what) {
  PortReads& reads = port_reads_[slice];
  uint64_t offset = (region.virtual_first + (read.addr - region.first) - region.layout.base) & ~uint64_t(0xFF);
  uint8_t code = read_meta_code(memory, region.layout, offset);
  uint64_t meta_line = (region.layout.meta + (offset >> 9)) & ~uint64_t(kBeatBytes - 1);
  std::string tile = what + ", a tile of code " + std::to_string(code);

  if (code >= 1 && code < kCodeRaw && read.beats == code) {
    reads.code_length_issued[meta_line] = read.issued;
    coded_reads.code_length++;
    return;
  }
  if (read.beats != 8) {
    fail(tile + ": expected as many beats as its code, or 8 behind a metadata miss");
    return;
  }
  if (code == kCodeRaw) {
    coded_reads.raw++;
    return;
  }

  // Only a metadata miss reads a tile whole without its code. Either the entry read the line
  // itself under the same ID, or it waited on a line read in flight by another entry. The
  // reads of one context leave in allocation order, so a read at the length of a known code
  // of the same line shows that the line was resident before the whole read was queued.
  auto last = reads.last_by_id.find(read.id);
  bool own_line = last != reads.last_by_id.end() && last->second.beats == 1 && last->second.addr == meta_line;
  auto line_read = reads.metadata_issued.find(meta_line);
  auto known = reads.code_length_issued.find(meta_line);
  bool line_in_flight = line_read != reads.metadata_issued.end() &&
                        (known == reads.code_length_issued.end() || known->second < line_read->second);

  // A whole read that waited for a walk can leave after a later entry read the tile at its code
  // length, so with translation on any earlier read of the line allows it.
  bool translated = reference.translating(static_cast<uint32_t>(region.context), read.issued) ||
                    (line_read != reads.metadata_issued.end() &&
                     reference.translating(static_cast<uint32_t>(region.context), line_read->second));
  if (translated && line_read != reads.metadata_issued.end()) line_in_flight = true;
  if (own_line) coded_reads.own_line++;
  if (!own_line && line_in_flight) coded_reads.line_in_flight++;
  if (!own_line && !line_in_flight) {
    fail(tile + ": read whole although no metadata read of line " + hex(meta_line) +
         " came before it under its ID or was in flight without a read of a known code after it");
  }
}

// configuration

void TopEnv::queue_write(uint32_t address, uint32_t data, uint32_t strobe, bool check,
                         std::function<void(uint32_t, uint32_t)> done) {
  AxilOp op;
  op.write = true;
  op.addr = address;
  op.data = data;
  op.strb = strobe;
  op.check = check;
  op.done = std::move(done);
  axil.writes.push_back(op);
}

void TopEnv::queue_read(uint32_t address, bool check, std::function<void(uint32_t, uint32_t)> done) {
  AxilOp op;
  op.addr = address;
  op.check = check;
  op.done = std::move(done);
  axil.reads.push_back(op);
}

bool TopEnv::write_reg(uint32_t address, uint32_t data, uint32_t strobe, uint32_t* resp) {
  bool finished = false;
  queue_write(address, data, strobe, true, [&](uint32_t r, uint32_t) {
    finished = true;
    if (resp) *resp = r;
  });
  return run([&] { return finished; }, 20000, "register write " + hex(address));
}

bool TopEnv::read_reg(uint32_t address, uint32_t* data, uint32_t* resp) {
  bool finished = false;
  queue_read(address, true, [&](uint32_t r, uint32_t value) {
    finished = true;
    if (data) *data = value;
    if (resp) *resp = r;
  });
  return run([&] { return finished; }, 20000, "register read " + hex(address));
}

bool TopEnv::read_stat(int context, int counter, uint64_t* value) {
  uint32_t low = 0;
  uint32_t high = 0;
  if (!read_reg(reg::stat(context, counter), &low)) return false;
  if (!read_reg(reg::stat(context, counter) + 4, &high)) return false;
  *value = uint64_t(high & 0xFFFF) << 32 | low;
  return true;
}

void TopEnv::queue_commit(uint32_t slot, const Descriptor& descriptor, bool all_words) {
  for (int word = 0; word < kWordVersion; word++) {
    uint32_t value = descriptor_word(descriptor, word);
    if (!all_words && value == descriptor_word(registers.committed(slot), word)) continue;
    uint32_t ignored = random_word() & ~slot_word_mask(word);
    queue_write(reg::slot(slot, word), value | ignored);
  }
  queue_write(reg::slot(slot, kWordVersion), (descriptor.version & 0xFF) | (random_word() & ~0xFFu));
}

bool TopEnv::commit(uint32_t slot, const Descriptor& descriptor, bool all_words) {
  queue_commit(slot, descriptor, all_words);
  return run([this] { return axil.writes.empty() && !axil.write_busy; }, 40000, "descriptor commit");
}

// surfaces

uint64_t TopEnv::allocate(uint64_t bytes) {
  uint64_t base = next_base_;
  next_base_ += ((bytes + 0xFFF) & ~uint64_t(0xFFF)) + 0x1000 * (1 + below(3));
  return base;
}

uint64_t TopEnv::allocate_virtual(uint64_t bytes) {
  uint64_t base = next_virtual_;
  next_virtual_ += ((bytes + kXlatePageBytes - 1) & ~(kXlatePageBytes - 1)) + kXlatePageBytes;
  return base;
}

void TopEnv::add_region(uint64_t first, uint64_t bytes, int context, RegionKind kind, uint64_t virtual_first,
                        const Descriptor* layout) {
  Region region;
  region.first = first;
  region.last = first + bytes - 1;
  region.virtual_first = virtual_first == UINT64_MAX ? first : virtual_first;
  if (layout) region.layout = *layout;
  region.context = context;
  region.kind = kind;
  regions_[first] = region;
}

void TopEnv::add_coded_surface(const Surface& surface) {
  const Descriptor& layout = surface.descriptor;
  int context = static_cast<int>(layout.context);
  add_region(layout.base, surface.data_bytes(), context, kCodedData);
  regions_[layout.base].layout = layout;
  add_region(layout.meta, 4096, context, kMetadata);
}

void TopEnv::retire_regions() {
  for (auto& entry : regions_) entry.second.retired = true;
}

int TopEnv::context_of(uint64_t address) const {
  const Region* region = region_of(address);
  return region ? region->context : -1;
}

bool TopEnv::describe(uint64_t address, RegionKind* kind, int* context, uint64_t* virtual_address) const {
  const Region* region = region_of(address);
  if (!region) return false;
  *kind = region->kind;
  *context = region->context;
  *virtual_address = region->virtual_first + (address - region->first);
  return true;
}

const TopEnv::Region* TopEnv::region_of(uint64_t address) const {
  auto found = regions_.upper_bound(address);
  if (found == regions_.begin()) return nullptr;
  --found;
  return address <= found->second.last ? &found->second : nullptr;
}

Surface TopEnv::make_surface(uint32_t slot, uint32_t texel, uint32_t width, uint32_t height,
                             uint32_t context) {
  Surface surface;
  surface.slot = slot;
  surface.width = width;
  surface.height = height;
  uint32_t tiles_across = ((width << texel) + 31) / 32;
  Descriptor& descriptor = surface.descriptor;
  descriptor.enable = true;
  descriptor.texel = texel;
  descriptor.pitch = (tiles_across * 256 + 511) / 512 + below(2);
  descriptor.context = context;
  descriptor.clear = random_word();
  descriptor.version = below(200);
  descriptor.base = allocate(surface.data_bytes());
  add_region(descriptor.base, surface.data_bytes(), static_cast<int>(context), kRawData);
  fill_random(surface);
  return surface;
}

Surface TopEnv::copy_layout(const Surface& surface) {
  Surface copy = surface;
  copy.descriptor.base = allocate(surface.data_bytes());
  add_region(copy.descriptor.base, surface.data_bytes(), static_cast<int>(surface.descriptor.context), kRawData);
  fill_random(copy);
  return copy;
}

void TopEnv::fill_random(const Surface& surface) {
  uint64_t bytes = surface.data_bytes();
  std::vector<uint8_t> data(bytes);
  for (uint64_t i = 0; i < bytes; i += 4) {
    uint32_t value = random_word();
    std::memcpy(&data[i], &value, 4);
  }
  memory.write(surface.descriptor.base, bytes, data.data());
}

Quad TopEnv::bilinear(const Surface& surface, uint32_t u, uint32_t v) const {
  Quad quad;
  quad.slot = surface.slot;
  quad.lane_valid = 0xF;
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = static_cast<uint16_t>((u + (lane & 1)) % surface.width);
    quad.y[lane] = static_cast<uint16_t>((v + (lane >> 1)) % surface.height);
  }
  return quad;
}

Quad TopEnv::scattered(const Surface& surface) {
  Quad quad;
  quad.slot = surface.slot;
  quad.lane_valid = chance(0.8) ? 0xF : static_cast<uint8_t>(below(16));
  for (int lane = 0; lane < kLanes; lane++) {
    if (lane > 0 && chance(0.2)) {
      quad.x[lane] = quad.x[lane - 1];
      quad.y[lane] = quad.y[lane - 1];
      continue;
    }
    quad.x[lane] = static_cast<uint16_t>(below(surface.width));
    quad.y[lane] = static_cast<uint16_t>(below(surface.height));
  }
  return quad;
}

void TopEnv::issue(int port_index, const Quad& quad, int tag) {
  Request request;
  request.quad = quad;
  request.tag = tag;
  port[port_index].queue.push_back(request);
}

void TopEnv::set_backpressure(double valid_rate, double ready_rate) {
  for (auto& client : port) {
    client.valid_rate = valid_rate;
    client.ready_rate = ready_rate;
  }
}

void TopEnv::set_memory(int latency_min, int latency_max, double ar_ready_rate, double beat_rate) {
  for (auto& model : memories) {
    model->config.latency_min = latency_min;
    model->config.latency_max = latency_max;
    model->config.ar_ready_rate = ar_ready_rate;
    model->config.beat_rate = beat_rate;
  }
}

}  // namespace top
