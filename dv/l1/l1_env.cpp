#include "l1_env.h"

#include <algorithm>
#include <cinttypes>
#include <cstdarg>
#include <cstdio>

namespace l1 {

namespace {

std::string format(const char* pattern, ...) __attribute__((format(printf, 1, 2)));

std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

void encode_descriptor(const Descriptor& desc, uint32_t* record) {
  for (int word = 0; word < 4; word++) record[word] = 0;
  uint32_t enable = desc.enable ? 1 : 0;
  uint32_t base = static_cast<uint32_t>(desc.base >> 12);
  uint32_t pitch = desc.pitch;
  uint32_t texel = static_cast<uint32_t>(desc.texel_log2);
  uint32_t comp = desc.compressed ? 1 : 0;
  uint32_t meta = static_cast<uint32_t>(desc.meta_base >> 12);
  uint32_t ctx = static_cast<uint32_t>(desc.ctx);
  uint32_t clear = desc.clear;
  uint32_t version = static_cast<uint32_t>(desc.version);
  put_bits(record, kDescEnable, 1, &enable);
  put_bits(record, kDescBase, 28, &base);
  put_bits(record, kDescPitch, 16, &pitch);
  put_bits(record, kDescTexel, 2, &texel);
  put_bits(record, kDescComp, 1, &comp);
  put_bits(record, kDescMeta, 28, &meta);
  put_bits(record, kDescCtx, 3, &ctx);
  put_bits(record, kDescClear, 32, &clear);
  put_bits(record, kDescVersion, 8, &version);
}

template <typename Port>
uint64_t field(const Port& port, int lsb, int width) {
  uint32_t value[2] = {0, 0};
  get_bits(port, lsb, width, value);
  return value[0] | (width > 32 ? static_cast<uint64_t>(value[1]) << 32 : 0);
}

}  // namespace

bool Env::trace_all = false;

Env::Env(uint32_t seed) : bench_(seed) {
  Vdut* d = dut();
  d->rst_n = 0;
  d->l1_id = kL1Id;
  d->sweep_valid = 0;
  d->inv_valid = 0;
  d->enable = 0;
  drive_idle_inputs();
  d->eval();
}

bool Env::fail(const std::string& reason) {
  if (!failed_) {
    failed_ = true;
    why_ = reason + format(" (clock %" PRIu64 ")", edge());
  }
  return false;
}

void Env::preload(int slot, const Descriptor& desc) {
  history_[slot].push_back({desc, 0, 0});
}

void Env::commit(int slot, const Descriptor& desc) {
  pending_commits_.push_back({slot, desc});
}

const Descriptor& Env::current(int slot) const {
  return history_.at(slot).back().desc;
}

const std::vector<Commit>& Env::history(int slot) const {
  return history_.at(slot);
}

uint64_t Env::queue(Quad quad) {
  quad.id = next_quad_id_++;
  if (!history_.count(quad.slot)) preload(quad.slot, Descriptor{});
  to_send_.push_back(quad);
  return quad.id;
}

const Completed* Env::find_completed(uint64_t id) const {
  for (const Completed& done : completed_) {
    if (done.quad.id == id) return &done;
  }
  return nullptr;
}

uint64_t Env::last_errored_fill(int slot, int version, uint64_t address) const {
  auto found = errored_fills_.find(SectorKey{slot, version, address});
  if (found == errored_fills_.end() || found->second.empty()) return 0;
  return found->second.back();
}

void Env::clear_counters() {
  first_accept_edge_ = 0;
  last_accept_edge_ = 0;
  accepted_count_ = 0;
  responses_ = 0;
}

size_t Env::distinct_sectors(const Quad& quad, const Descriptor& desc) const {
  std::set<uint64_t> sectors;
  for (int lane = 0; lane < kLanes; lane++) {
    if ((quad.lane_valid >> lane) & 1) sectors.insert(locate(desc, quad.x[lane], quad.y[lane]).address);
  }
  return sectors.size();
}

std::map<int, StatCount> Env::expected_stats() const {
  std::map<int, StatCount> expected;
  for (const Completed& done : completed_) {
    if (done.faulty) continue;
    const Descriptor& desc = history_.at(done.quad.slot)[done.descriptor].desc;
    expected[desc.ctx].hits += distinct_sectors(done.quad, desc);
  }
  for (const Miss& miss : misses_) {
    if (miss.outdated) continue;
    expected[miss.ctx].misses++;
    expected[miss.ctx].hits--;
  }
  return expected;
}

std::string Env::describe(const Quad& quad) const {
  std::string text = format("quad #%" PRIu64 " slot %d lanes 0x%x", quad.id, quad.slot, quad.lane_valid);
  for (int lane = 0; lane < kLanes; lane++) {
    if ((quad.lane_valid >> lane) & 1) text += format(" (%u,%u)", quad.x[lane], quad.y[lane]);
  }
  return text;
}

void Env::drive_idle_inputs() {
  Vdut* d = dut();
  d->s_tex_req_valid = 0;
  d->s_tex_req_slot = 0;
  d->s_tex_req_lane_valid = 0;
  d->s_tex_req_x = 0;
  d->s_tex_req_y = 0;
  d->m_tex_rsp_ready = 0;
  d->bcast_valid = 0;
  d->bcast_slot = 0;
  for (int word = 0; word < 4; word++) d->bcast_desc[word] = 0;
  for (int word = 0; word < 4; word++) d->bcast_old_desc[word] = 0;
  d->m_refill_ready = 0;
  d->s_refill_rsp_valid = 0;
  d->s_refill_rsp_slot = 0;
  for (int word = 0; word < 4; word++) d->s_refill_rsp_desc[word] = 0;
  d->m_req_ready = 0;
  d->s_fill_valid = 0;
  for (int word = 0; word < 17; word++) d->s_fill_data[word] = 0;
  d->epoch = epoch_;
}

void Env::drop_traffic() {
  accepted_.clear();
  outstanding_.clear();
  pending_sectors_.clear();
  fill_active_ = false;
  refills_.clear();
  offering_ = false;
  seen_slots_.clear();
  rsp_held_ = false;
  req_held_ = false;
  refill_held_ = false;
  quiet_since_ = 0;
}

bool Env::start() {
  return reset_mid_traffic(4);
}

bool Env::reset_mid_traffic(int low_clocks, int walk_clocks) {
  Vdut* d = dut();
  d->rst_n = 0;
  d->l1_id = kL1Id;
  d->sweep_valid = 0;
  d->inv_valid = 0;
  d->enable = 0;
  drive_idle_inputs();
  d->eval();
  drop_traffic();
  in_reset_ = true;
  enabled_ = false;
  reset_edges_ = 0;

  for (int clock = 0; clock < low_clocks; clock++) {
    if (!sample_and_tick()) return false;
  }
  d->rst_n = 1;
  in_reset_ = false;
  d->eval();

  // enable follows init_done by one register, as at the top
  uint64_t released = edge();
  while (!enabled_) {
    if (!sample_and_tick()) return false;
    if (d->init_done) {
      enabled_ = true;
      d->enable = 1;
      last_progress_ = edge();
    }
    if (walk_clocks >= 0 && edge() - released >= static_cast<uint64_t>(walk_clocks)) {
      return reset_mid_traffic(low_clocks);
    }
    if (edge() - released > kInitLimit) {
      return fail(format("init_done still low %" PRIu64 " clocks after reset", kInitLimit));
    }
    if (!enabled_) {
      d->eval();
      continue;
    }
    drive();
  }
  return !failed_;
}

bool Env::step() {
  if (failed_) return false;
  if (!sample_and_tick()) return false;
  drive();
  return !failed_;
}

bool Env::run(uint64_t clocks) {
  for (uint64_t clock = 0; clock < clocks; clock++) {
    if (!step()) return false;
  }
  return true;
}

bool Env::run_until_idle(uint64_t limit) {
  return run_until([this] { return idle(); }, limit, "the queued quads to complete");
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  uint64_t start = edge();
  while (!done()) {
    if (!step()) return false;
    if (edge() - start > limit) return fail("timed out waiting for " + what);
  }
  return true;
}

void Env::release_fills() {
  hold_fills = false;
  hold_miss = nullptr;
  for (auto& entry : outstanding_) misses_[entry.second].held = false;
}

void Env::set_epoch(int value) {
  if (value == epoch_) return;
  epoch_ = value;
  epoch_changes_.push_back({edge(), value});
  dut()->epoch = epoch_;
  dut()->eval();
}

size_t Env::last_broadcast(int slot, size_t from, uint64_t now) const {
  const std::vector<Commit>& commits = history_.at(slot);
  size_t last = from;
  for (size_t index = from + 1; index < commits.size(); index++) {
    if (commits[index].bcast_edge <= now) last = index;
  }
  return last;
}

bool Env::errored_fill_between(const SectorKey& key, uint64_t after, uint64_t until) const {
  auto found = errored_fills_.find(key);
  if (found == errored_fills_.end()) return false;
  for (uint64_t delivered : found->second) {
    if (delivered >= after && delivered <= until) return true;
  }
  return false;
}

bool Env::line_abandoned_between(const SectorKey& key, uint64_t after, uint64_t before) const {
  for (uint64_t half = 0; half < 2; half++) {
    SectorKey sector{std::get<0>(key), std::get<1>(key), std::get<2>(key) ^ (half * 64)};
    auto found = errored_fills_.find(sector);
    if (found == errored_fills_.end()) continue;
    for (uint64_t delivered : found->second) {
      if (delivered >= after && delivered < before) return true;
    }
  }
  return false;
}

bool Env::sample_and_tick() {
  Vdut* d = dut();
  uint64_t now = edge();

  if (in_reset_) {
    // the first edge of reset still shows the registered outputs of before
    if (reset_edges_ > 0 && (d->s_tex_req_ready || d->m_tex_rsp_valid || d->m_req_valid ||
                             d->m_refill_valid || d->s_fill_ready)) {
      return fail("a valid or ready output is high while rst_n is low");
    }
    reset_edges_++;
  } else if (!enabled_) {
    if (d->s_tex_req_ready) return fail("s_tex_req_ready high before enable");
    if (d->m_tex_rsp_valid || d->m_req_valid) return fail("response or miss during the init walk");
  } else {
    if (!check_stability(now)) return false;
    bool miss = d->m_req_valid && d->m_req_ready;
    bool fill = d->s_fill_valid && d->s_fill_ready;
    bool response = d->m_tex_rsp_valid && d->m_tex_rsp_ready;
    bool request = d->s_tex_req_valid && d->s_tex_req_ready;
    bool refill = d->m_refill_valid && d->m_refill_ready;

    // a quad answered in this clock still owns its misses
    if (miss && !check_miss(now)) return false;
    if (fill) take_fill(now);
    if (response && !check_response(now)) return false;

    if (request) {
      Accepted entry;
      entry.quad = to_send_.front();
      to_send_.pop_front();
      offering_ = false;
      entry.accept_edge = now;
      const std::vector<Commit>& commits = history_.at(entry.quad.slot);
      for (size_t index = 0; index < commits.size(); index++) {
        if (commits[index].visible_edge <= now) entry.first_descriptor = index;
      }
      if (trace) std::printf("%" PRIu64 ": accept %s\n", now, describe(entry.quad).c_str());
      accepted_.push_back(entry);
      if (accepted_count_ == 0) first_accept_edge_ = now;
      last_accept_edge_ = now;
      accepted_count_++;
    }

    if (refill) {
      int slot = d->m_refill_slot;
      if (!seen_slots_.count(slot)) {
        return fail(format("refill request for slot %d, which no quad has named", slot));
      }
      uint32_t delay = refill_delay_min + bench_.below(refill_delay_max - refill_delay_min + 1);
      refills_.push_back({slot, now + delay});
    }

    if (d->stat_valid) {
      stat_reports_[d->stat_ctx].hits += d->stat_hits;
      stat_reports_[d->stat_ctx].misses += d->stat_misses;
    }
    if (d->err_slot_disabled) disabled_pulses_++;
    if (d->err_bad_format) bad_format_pulses_++;

    if (check_epochs && !check_epoch_pending(now)) return false;

    if (request || response || miss || fill) last_progress_ = now;
    if ((!idle() || !outstanding_.empty()) && now - last_progress_ > kWatchdog) {
      return fail(format("watchdog: no transfer for %" PRIu64 " clocks, %zu quads queued, %zu in "
                         "flight, %zu misses outstanding",
                         kWatchdog, to_send_.size(), accepted_.size(), outstanding_.size()));
    }
    if (idle() && !outstanding_.empty()) {
      return fail(format("%zu misses outstanding with every quad answered", outstanding_.size()));
    }
  }

  if (!bench_.tick()) return fail("assertion in a bound checker");
  return true;
}

bool Env::check_stability(uint64_t now) {
  (void)now;
  Vdut* d = dut();

  if (rsp_held_) {
    if (!d->m_tex_rsp_valid) return fail("m_tex_rsp_valid dropped before the response was taken");
    bool same = d->m_tex_rsp_lane_valid == rsp_lane_valid_ && d->m_tex_rsp_lane_error == rsp_lane_error_;
    for (int word = 0; word < kLanes * kSectorWords; word++) {
      same = same && d->m_tex_rsp_data[word] == rsp_data_[word];
    }
    if (!same) return fail("response payload changed while valid was held");
  }
  rsp_held_ = d->m_tex_rsp_valid && !d->m_tex_rsp_ready;
  if (rsp_held_) {
    rsp_lane_valid_ = d->m_tex_rsp_lane_valid;
    rsp_lane_error_ = d->m_tex_rsp_lane_error;
    for (int word = 0; word < kLanes * kSectorWords; word++) rsp_data_[word] = d->m_tex_rsp_data[word];
  }

  if (req_held_) {
    if (!d->m_req_valid) return fail("m_req_valid dropped before the miss was taken");
    for (int word = 0; word < 5; word++) {
      if (d->m_req_data[word] != req_data_[word]) return fail("m_req_data changed while valid was held");
    }
  }
  req_held_ = d->m_req_valid && !d->m_req_ready;
  if (req_held_) {
    for (int word = 0; word < 5; word++) req_data_[word] = d->m_req_data[word];
  }

  if (refill_held_) {
    if (!d->m_refill_valid) return fail("m_refill_valid dropped before the refill was taken");
    if (d->m_refill_slot != refill_slot_) return fail("m_refill_slot changed while valid was held");
  }
  refill_held_ = d->m_refill_valid && !d->m_refill_ready;
  refill_slot_ = d->m_refill_slot;
  return true;
}

bool Env::lanes_match(const Accepted& accepted, const Descriptor& desc, uint8_t lane_error,
                      uint64_t now, std::string* problem) {
  Vdut* d = dut();
  const Quad& quad = accepted.quad;

  for (int lane = 0; lane < kLanes; lane++) {
    if (!((quad.lane_valid >> lane) & 1)) continue;
    bool error = (lane_error >> lane) & 1;
    if (desc.faulty()) {
      if (error) continue;
      *problem = format("lane %d: expected lane_error (%s, version %d), seen none", lane,
                        desc.disabled() ? "slot disabled" : "compressed with texel size not 4",
                        desc.version);
      return false;
    }

    Sector sector = locate(desc, quad.x[lane], quad.y[lane]);
    if (error) {
      SectorKey key{quad.slot, desc.version, sector.address};
      if (errored_fill_between(key, accepted.accept_edge, now)) continue;
      *problem = format("lane %d: expected sector 0x%010" PRIx64 " version %d, seen lane_error "
                        "with no errored fill of that sector since acceptance",
                        lane, sector.address, desc.version);
      return false;
    }

    for (int word = 0; word < kSectorWords; word++) {
      uint32_t seen = d->m_tex_rsp_data[lane * kSectorWords + word];
      uint32_t want = sector_word(sector.address, quad.slot, desc.version, word);
      if (seen == want) continue;
      *problem = format("lane %d: expected sector 0x%010" PRIx64 " version %d word %d = %08x, seen %08x",
                        lane, sector.address, desc.version, word, want, seen);
      for (const Commit& other : history_.at(quad.slot)) {
        if (other.desc.version == desc.version) continue;
        Sector elsewhere = locate(other.desc, quad.x[lane], quad.y[lane]);
        if (seen == sector_word(elsewhere.address, quad.slot, other.desc.version, word)) {
          *problem += format(" (the data of version %d)", other.desc.version);
          break;
        }
      }
      return false;
    }
  }
  return true;
}

bool Env::check_response(uint64_t now) {
  Vdut* d = dut();
  if (accepted_.empty()) return fail("response with no quad outstanding");
  const Accepted& head = accepted_.front();
  const Quad& quad = head.quad;
  uint8_t lane_valid = d->m_tex_rsp_lane_valid;
  uint8_t lane_error = d->m_tex_rsp_lane_error;

  if (lane_valid != quad.lane_valid) {
    return fail(format("response to %s: expected lane_valid 0x%x, seen 0x%x", describe(quad).c_str(),
                       quad.lane_valid, lane_valid));
  }
  if (lane_error & ~lane_valid) {
    return fail(format("response to %s: lane_error 0x%x set on an invalid lane", describe(quad).c_str(), lane_error));
  }

  // the one descriptor current at acceptance
  size_t index = head.first_descriptor;
  const Descriptor& desc = history_.at(quad.slot)[index].desc;
  std::string problem;
  if (!lanes_match(head, desc, lane_error, now, &problem)) {
    return fail(format("response to %s accepted at clock %" PRIu64 ": ", describe(quad).c_str(),
                       head.accept_edge) +
                problem);
  }
  if (trace) std::printf("%" PRIu64 ": response #%" PRIu64 " version %d\n", now, quad.id, desc.version);
  Completed done;
  done.quad = quad;
  done.descriptor = index;
  done.faulty = desc.faulty();
  done.lane_error = lane_error;
  done.accept_edge = head.accept_edge;
  done.response_edge = now;
  completed_.push_back(done);
  accepted_.pop_front();
  responses_++;
  return true;
}

bool Env::check_miss(uint64_t now) {
  Vdut* d = dut();
  const auto& data = d->m_req_data;
  Miss miss;
  int l1_id = static_cast<int>(field(data, kReqL1, 3));
  miss.id = static_cast<int>(field(data, kReqMissId, 5));
  miss.slot = static_cast<int>(field(data, kReqSlot, 10));
  miss.version = static_cast<int>(field(data, kReqVersion, 8));
  miss.ctx = static_cast<int>(field(data, kReqCtx, 3));
  bool comp = field(data, kReqComp, 1);
  uint32_t clear = static_cast<uint32_t>(field(data, kReqClear, 32));
  uint64_t tile = field(data, kReqTile, 32);
  int line = static_cast<int>(field(data, kReqLine, 1));
  int half = static_cast<int>(field(data, kReqSector, 1));
  uint64_t meta_address = field(data, kReqMetaAddr, 40);
  int meta_nibble = static_cast<int>(field(data, kReqMetaNibble, 1));
  miss.outdated = field(data, kReqOutdated, 1);
  miss.address = (tile << 8) + line * 128 + half * 64;
  miss.sent_edge = now;

  std::string stimulus = format("miss id %d slot %d version %d sector 0x%010" PRIx64 "%s", miss.id,
                                miss.slot, miss.version, miss.address, miss.outdated ? " outdated" : "");
  if (l1_id != kL1Id) return fail(format("%s: expected L1 %d, seen %d", stimulus.c_str(), kL1Id, l1_id));
  if (outstanding_.count(miss.id)) {
    return fail(format("%s: the id is still outstanding for sector 0x%010" PRIx64, stimulus.c_str(),
                       misses_[outstanding_[miss.id]].address));
  }

  // attribute the miss to a lane
  bool found = false;
  size_t matched = 0;
  uint64_t matched_accept = 0;
  std::string problem;
  for (const Accepted& entry : accepted_) {
    if (found) break;
    if (entry.quad.slot != miss.slot) continue;
    size_t index = entry.first_descriptor;
    const Descriptor& desc = history_.at(miss.slot)[index].desc;
    if (desc.faulty() || desc.version != miss.version) continue;
    for (int lane = 0; lane < kLanes && !found; lane++) {
      if (!((entry.quad.lane_valid >> lane) & 1)) continue;
      Sector sector = locate(desc, entry.quad.x[lane], entry.quad.y[lane]);
      if (sector.address != miss.address) continue;
      std::string wrong;
      if (miss.ctx != desc.ctx) wrong += format(" context %d/%d", desc.ctx, miss.ctx);
      if (comp != desc.compressed) wrong += format(" compression %d/%d", desc.compressed, comp);
      if (clear != desc.clear) wrong += format(" clear %08x/%08x", desc.clear, clear);
      if (meta_address != sector.meta_address) {
        wrong += format(" metadata address 0x%010" PRIx64 "/0x%010" PRIx64, sector.meta_address,
                        meta_address);
      }
      if (meta_nibble != sector.meta_nibble) {
        wrong += format(" nibble %d/%d", sector.meta_nibble, meta_nibble);
      }
      if (wrong.empty()) {
        found = true;
        matched = index;
        matched_accept = entry.accept_edge;
      } else if (problem.empty()) {
        problem = format("%s for %s lane %d: expected/seen", stimulus.c_str(),
                         describe(entry.quad).c_str(), lane) +
                  wrong;
      }
    }
  }
  if (!found) {
    if (!problem.empty()) return fail(problem);
    return fail(stimulus + ": matches no lane of an outstanding quad under a descriptor it may use");
  }

  if (miss.outdated && last_broadcast(miss.slot, matched, now) == matched) {
    return fail(stimulus + ": outdated bit set, but its slot has no later commit");
  }

  // A second miss for a pending sector is allowed only on a new line. That needs an errored fill
  // of the line taken no earlier than the acceptance of the oldest quad that could have sent the
  // pending miss, and before this miss.
  SectorKey key{miss.slot, miss.version, miss.address};
  if (!miss.outdated) {
    std::vector<Pending>& pending = pending_sectors_[key];
    for (const Pending& other : pending) {
      if (line_abandoned_between(key, other.earliest_accept, now)) continue;
      return fail(format("%s: a second miss for the sector while id %d is outstanding, with no errored "
                         "fill of its line since clock %" PRIu64,
                         stimulus.c_str(), other.id, other.earliest_accept));
    }
    pending.push_back({miss.id, matched_accept});
  }

  uint32_t latency = latency_of ? latency_of(miss)
                                : fill_latency_min + bench_.below(fill_latency_max - fill_latency_min + 1);
  miss.due_edge = now + latency;
  miss.held = hold_fills || (hold_miss && hold_miss(miss));
  miss.error = error_miss ? error_miss(miss) : bench_.chance(error_chance);

  // the epoch is unknown if it changed while the oldest quad in flight waited
  uint64_t window = accepted_.empty() ? now : accepted_.front().accept_edge;
  int value = epoch_;
  for (auto change = epoch_changes_.rbegin(); change != epoch_changes_.rend(); ++change) {
    if (change->first + 1 >= window) {
      value = -1;
      break;
    }
  }
  miss.epoch = value;

  if (trace) std::printf("%" PRIu64 ": %s\n", now, stimulus.c_str());
  outstanding_[miss.id] = misses_.size();
  misses_.push_back(miss);
  peak_outstanding_ = std::max(peak_outstanding_, outstanding_.size());
  if (outstanding_.size() > kMissIds) {
    return fail(format("%zu misses outstanding, more than the miss table holds", outstanding_.size()));
  }
  return true;
}

void Env::take_fill(uint64_t now) {
  misses_[fill_index_].fill_edge = now;
  const Miss& miss = misses_[fill_index_];
  if (trace) std::printf("%" PRIu64 ": fill id %d%s\n", now, miss.id, miss.error ? " error" : "");
  SectorKey key{miss.slot, miss.version, miss.address};
  if (miss.error) errored_fills_[key].push_back(now);
  outstanding_.erase(miss.id);
  auto pending = pending_sectors_.find(key);
  if (pending != pending_sectors_.end()) {
    std::vector<Pending>& misses = pending->second;
    misses.erase(std::remove_if(misses.begin(), misses.end(),
                                [&miss](const Pending& entry) { return entry.id == miss.id; }),
                 misses.end());
    if (misses.empty()) pending_sectors_.erase(pending);
  }
  fill_active_ = false;
}

void Env::start_fill() {
  Vdut* d = dut();
  d->s_fill_valid = 0;
  if (hold_fills || bench_.chance(fill_gap_chance)) return;
  uint64_t next = edge();
  std::vector<size_t> ready;
  for (auto& entry : outstanding_) {
    const Miss& miss = misses_[entry.second];
    if (!miss.held && miss.due_edge <= next) ready.push_back(entry.second);
  }
  if (ready.empty()) return;

  fill_index_ = ready[bench_.below(static_cast<uint32_t>(ready.size()))];
  const Miss& miss = misses_[fill_index_];
  uint32_t head = static_cast<uint32_t>(kL1Id) | static_cast<uint32_t>(miss.id) << kFillMissId |
                  (miss.error ? 1u : 0u) << kFillError;
  put_bits(d->s_fill_data, 0, kFillData, &head);

  // an errored fill carries wrong data, so a lane that ignores the error also fails on data
  for (int word = 0; word < kSectorWords; word++) {
    uint32_t value = sector_word(miss.address, miss.slot, miss.version, word);
    if (miss.error) value = ~value;
    put_bits(d->s_fill_data, kFillData + 32 * word, 32, &value);
  }
  d->s_fill_valid = 1;
  fill_active_ = true;
}

void Env::load_quad(const Quad& quad) {
  Vdut* d = dut();
  d->s_tex_req_valid = 1;
  d->s_tex_req_slot = quad.slot;
  d->s_tex_req_lane_valid = quad.lane_valid;
  uint64_t xs = 0;
  uint64_t ys = 0;
  for (int lane = 0; lane < kLanes; lane++) {
    xs |= static_cast<uint64_t>(quad.x[lane] & 0xffff) << (16 * lane);
    ys |= static_cast<uint64_t>(quad.y[lane] & 0xffff) << (16 * lane);
  }
  d->s_tex_req_x = xs;
  d->s_tex_req_y = ys;
  seen_slots_.insert(quad.slot);
}

void Env::drive() {
  Vdut* d = dut();
  uint64_t next = edge();

  // broadcast with the old descriptor beside the new one
  d->bcast_valid = 0;
  if (!pending_commits_.empty()) {
    int slot = pending_commits_.front().first;
    Descriptor desc = pending_commits_.front().second;
    pending_commits_.pop_front();
    uint32_t record[4];
    encode_descriptor(history_.count(slot) ? current(slot) : Descriptor{}, record);
    for (int word = 0; word < 4; word++) d->bcast_old_desc[word] = record[word];
    history_[slot].push_back({desc, next, next + kCommitDelay});
    if (trace) std::printf("%" PRIu64 ": broadcast slot %d version %d\n", next, slot, desc.version);
    encode_descriptor(desc, record);
    d->bcast_slot = slot;
    for (int word = 0; word < 4; word++) d->bcast_desc[word] = record[word];
    d->bcast_valid = 1;
  }

  // As from the table, an answer carries the descriptor current when it leaves and never
  // leaves in the clock of a broadcast.
  d->s_refill_rsp_valid = 0;
  if (!d->bcast_valid && !hold_refills && !refills_.empty() && refills_.front().due <= next) {
    int slot = refills_.front().slot;
    refills_.pop_front();
    uint32_t record[4];
    encode_descriptor(history_.count(slot) ? current(slot) : Descriptor{}, record);
    d->s_refill_rsp_slot = slot;
    for (int word = 0; word < 4; word++) d->s_refill_rsp_desc[word] = record[word];
    d->s_refill_rsp_valid = 1;
  }
  d->m_refill_ready = bench_.chance(refill_ready_chance);

  if (!offering_) {
    d->s_tex_req_valid = 0;
    if (!hold_requests && !to_send_.empty() && !bench_.chance(request_gap_chance)) {
      load_quad(to_send_.front());
      offering_ = true;
    }
  }

  d->m_tex_rsp_ready = bench_.chance(rsp_ready_chance);
  d->m_req_ready = bench_.chance(req_ready_chance);
  if (!fill_active_) start_fill();
  d->epoch = epoch_;
  d->eval();
  if (probe_handshakes) probe();
}

bool Env::probe() {
  Vdut* d = dut();

  uint8_t valid = d->s_tex_req_valid;
  uint8_t ready = d->s_tex_req_ready;
  d->s_tex_req_valid = !valid;
  d->eval();
  bool tex_ok = d->s_tex_req_ready == ready;
  d->s_tex_req_valid = valid;

  uint8_t fill_valid = d->s_fill_valid;
  uint8_t fill_ready = d->s_fill_ready;
  d->s_fill_valid = !fill_valid;
  d->eval();
  bool fill_ok = d->s_fill_ready == fill_ready;
  d->s_fill_valid = fill_valid;
  d->eval();

  if (!tex_ok) return fail("s_tex_req_ready depends combinationally on s_tex_req_valid");
  if (!fill_ok) return fail("s_fill_ready depends combinationally on s_fill_valid");
  return true;
}

bool Env::check_epoch_pending(uint64_t now) {
  Vdut* d = dut();
  int pending = d->epoch_pending;
  for (auto& entry : outstanding_) {
    const Miss& miss = misses_[entry.second];
    if (miss.epoch < 0 || miss.sent_edge + 2 > now) continue;
    if (!((pending >> miss.epoch) & 1)) {
      return fail(format("epoch_pending 0x%x with miss id %d of epoch %d outstanding since clock %" PRIu64,
                         pending, miss.id, miss.epoch, miss.sent_edge));
    }
  }

  if (!idle() || !outstanding_.empty()) {
    quiet_since_ = 0;
  } else if (quiet_since_ == 0) {
    quiet_since_ = now;
  } else if (now - quiet_since_ > 32 && pending != 0) {
    return fail(format("epoch_pending 0x%x with no quad in flight for 32 clocks", pending));
  }
  return true;
}

}  // namespace l1
