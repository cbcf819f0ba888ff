#include "slice_env.h"

#include <algorithm>
#include <cstdio>

namespace l2 {

namespace {

// an error answer may follow the failed read's last beat by a few clocks, while the entry is released
constexpr uint64_t kErrorSlack = 64;
constexpr uint64_t kCommitSettle = 64;
constexpr int kFailuresPrinted = 20;

uint32_t key_of(uint32_t l1, uint32_t miss_id) { return l1 * kMissIds + miss_id; }

}  // namespace

uint32_t set_of(uint32_t tile, uint32_t line) {
  uint64_t address = (uint64_t(tile) << 1) | line;
  uint32_t set = 0;
  for (int group = 0; group < 33; group += 7) set ^= uint32_t(address >> group) & 0x7F;
  return set;
}

uint32_t slice_of(uint32_t tile) {
  uint32_t slice = 0;
  for (int group = 0; group < 32; group += 2) slice ^= (tile >> group) & 3;
  return slice;
}

SliceConfig::SliceConfig() {
  for (int ctx = 0; ctx < kContexts; ctx++) {
    way_mask[ctx] = 0xFFFF;
    weight[ctx] = 1;
    quota[ctx] = 64;
    floor[ctx] = 0;
    tb_rate[ctx] = 256;
    tb_depth[ctx] = 1024;
  }
}

SliceEnv::SliceEnv(uint32_t seed, const std::string& name)
    : bench(seed),
      memory(image, seed * 2654435761u + 1, name),
      random(seed ^ 0x5bd1e995u),
      failures_(name, kFailuresPrinted) {
  memory.config.max_beats = 8;
  memory.config.allow_id_pair = false;
  memory.config.beat_cap = config.beat_cap;
  memory.on_issue = [this](const ctc::AxiReadRecord& read) { issue_read(read); };
  memory.on_beat = [this](const ctc::AxiReadRecord& read, uint32_t beat) { beat_read(read, beat); };
}

bool SliceEnv::chance(double probability) {
  return std::uniform_real_distribution<double>(0.0, 1.0)(random) < probability;
}

uint32_t SliceEnv::below(uint32_t limit) { return limit ? random() % limit : 0; }

void SliceEnv::apply_config() {
  config_dirty_ = true;
  memory.config.beat_cap = config.beat_cap;
}

void SliceEnv::define_slot(uint32_t slot, const Descriptor& descriptor) { slots_[slot] = descriptor; }

void SliceEnv::commit(uint32_t slot, uint32_t version) { bcasts_.emplace_back(slot, version); }

void SliceEnv::fail(const std::string& message) { failures_.add(bench.cycle(), message); }

std::string SliceEnv::describe(const Request& request) const {
  char text[200];
  std::snprintf(text, sizeof text, "L1 %u miss %d slot %u v%u ctx %u tile %s line %u sector %u%s%s", request.l1,
                request.miss_id, request.slot, request.version, request.ctx,
                hex(uint64_t(request.tile) << 8).c_str(), request.line, request.sector,
                request.comp ? " compressed" : "", request.outdated ? " outdated" : "");
  return text;
}

// reset and initialization

bool SliceEnv::power_up(int clocks) { return reset(clocks); }

bool SliceEnv::reset(int clocks) {
  abandon();
  reset_remaining_ = clocks;
  while (reset_remaining_ > 0) step();
  release_cycle_ = bench.cycle();
  init_seen_ = false;
  for (uint64_t waited = 0; !enable_; waited++) {
    if (waited > kInitLimit + 4) {
      fail("init_done not raised within 2048 clocks of reset release (Clocking and reset)");
      return false;
    }
    step();
  }
  return true;
}

void SliceEnv::abandon() {
  for (auto serial : queue_) records_[serial].abandoned = true;
  for (auto& entry : pending_) records_[entry.second].abandoned = true;
  if (presenting_) records_[presented_].abandoned = true;
  queue_.clear();
  pending_.clear();
  presenting_ = false;
  for (int l1 = 0; l1 < kL1s; l1++) busy_ids_[l1] = 0;
  waiting_tiles_.clear();
  waiting_meta_.clear();
  bcasts_.clear();
  for (auto& version : versions_) version = 0;

  for (auto& read : reads_) {
    if (read.finished == kNever) read.finished = bench.cycle();
  }
  read_index_.clear();
  id_reads_.clear();
  for (int ctx = 0; ctx < kContexts; ctx++) {
    ids_[ctx].clear();
    accepted_[ctx] = 0;
    beats_[ctx] = 0;
    stat_hits_[ctx] = 0;
    stat_misses_[ctx] = 0;
    stat_beats_[ctx] = 0;
  }
  err_read_ = err_meta_read_ = err_decode_ = 0;
  decode_errors_expected_ = 0;
  errored_data_reads_ = errored_meta_reads_ = 0;
  blocked_history_.clear();
  fill_stalled_ = false;
}

// requests

Request SliceEnv::make_request(uint32_t slot, uint32_t tile, uint32_t line, uint32_t sector, uint32_t l1) const {
  const Descriptor& descriptor = slots_.at(slot);
  Request request;
  request.l1 = l1;
  request.slot = slot;
  request.version = versions_[slot];
  request.ctx = descriptor.ctx;
  request.comp = descriptor.comp;
  request.clear = descriptor.clear;
  request.tile = tile;
  request.line = line;
  request.sector = sector;
  uint64_t offset = ((uint64_t(tile) << 8) - descriptor.base) & ctc::kAddressMask;
  request.meta_addr = (descriptor.meta_base + (offset >> 9)) & ctc::kAddressMask;
  request.meta_nibble = (offset >> 8) & 1;
  return request;
}

uint64_t SliceEnv::send(const Request& request) {
  Record record;
  record.request = request;
  record.queued = bench.cycle();
  auto found = version_generation_.find(request.slot << 8 | request.version);
  record.generation = found == version_generation_.end() ? 0 : found->second;
  tile_ctx_[request.tile] = request.ctx;
  tile_request_[request.tile] = request;
  if (request.comp) meta_ctx_[request.meta_line()] = request.ctx;
  records_.push_back(record);
  queue_.push_back(records_.size() - 1);
  return records_.size() - 1;
}

size_t SliceEnv::outstanding(uint32_t ctx) const {
  size_t count = 0;
  for (auto serial : queue_) count += records_[serial].request.ctx == ctx;
  for (auto& entry : pending_) count += records_[entry.second].request.ctx == ctx;
  if (presenting_) count += records_[presented_].request.ctx == ctx;
  return count;
}

size_t SliceEnv::outstanding_slot(uint32_t slot, uint32_t version) const {
  auto matches = [&](uint64_t serial) {
    const Request& request = records_[serial].request;
    return request.slot == slot && request.version == version;
  };
  size_t count = 0;
  for (auto serial : queue_) count += matches(serial);
  for (auto& entry : pending_) count += matches(entry.second);
  if (presenting_) count += matches(presented_);
  return count;
}

// memory image

TileBytes SliceEnv::tile_bytes(uint32_t tile) const {
  TileBytes bytes;
  image.read(uint64_t(tile) << 8, kTileBytes, bytes.data());
  return bytes;
}

void SliceEnv::write_tile(uint32_t tile, const TileBytes& bytes) {
  auto& history = snapshots_[tile];
  if (history.empty()) history.push_back({0, tile_bytes(tile)});
  generation_++;
  image.write(uint64_t(tile) << 8, kTileBytes, bytes.data());
  history.push_back({generation_, bytes});
}

void SliceEnv::rewrite_tile(uint32_t tile) {
  TileBytes bytes;
  for (auto& byte : bytes) byte = uint8_t(random());
  write_tile(tile, bytes);
}

int SliceEnv::meta_code(const Request& request) const {
  uint8_t byte = image.read_byte(request.meta_addr);
  return request.meta_nibble ? byte >> 4 : byte & 15;
}

bool SliceEnv::expected_sector(const Record& record, std::vector<Sector>& candidates) const {
  const Request& request = record.request;
  uint32_t start = request.line * 128 + request.sector * 64;

  if (request.comp) {
    TileBytes raw = tile_bytes(request.tile);
    TileBytes decoded;
    if (!decode_tile(uint32_t(meta_code(request)), raw.data(), request.clear, decoded)) return false;
    Sector sector;
    std::copy(decoded.begin() + start, decoded.begin() + start + kSectorBytes, sector.begin());
    candidates.push_back(sector);
    return true;
  }

  auto found = snapshots_.find(request.tile);
  if (found == snapshots_.end()) {
    Sector sector;
    image.read((uint64_t(request.tile) << 8) + start, kSectorBytes, sector.data());
    candidates.push_back(sector);
    return true;
  }
  const auto& history = found->second;
  for (size_t index = 0; index < history.size(); index++) {
    bool current_at_start = index + 1 == history.size() || history[index + 1].generation > record.generation;
    if (history[index].generation < record.generation && !current_at_start) continue;
    Sector sector;
    std::copy(history[index].bytes.begin() + start, history[index].bytes.begin() + start + kSectorBytes,
              sector.begin());
    candidates.push_back(sector);
  }
  return true;
}

bool SliceEnv::error_allowed(const Record& record) const {
  const Request& request = record.request;
  for (const auto& read : reads_) {
    bool relevant = read.meta ? request.comp && read.addr == request.meta_line() : read.tile == request.tile;
    if (!relevant || read.error_at == kNever || read.error_at > record.answered) continue;
    if (read.finished != kNever && read.finished + kErrorSlack < record.accepted) continue;
    return true;
  }
  return false;
}

// clocking

void SliceEnv::drive_config() {
  Vdut* dut = bench.dut();
  dut->cfg_part_mode = config.part_mode;
  dut->cfg_stereo_a = config.stereo_a;
  dut->cfg_stereo_b = config.stereo_b;
  for (int ctx = 0; ctx < kContexts; ctx++) {
    set_field(dut->cfg_way_mask, 16 * ctx, 16, config.way_mask[ctx]);
    set_field(dut->cfg_weight, 4 * ctx, 4, config.weight[ctx]);
    set_field(dut->cfg_quota, 7 * ctx, 7, config.quota[ctx]);
    set_field(dut->cfg_floor, 7 * ctx, 7, config.floor[ctx]);
    set_field(dut->cfg_tb_rate, 9 * ctx, 9, config.tb_rate[ctx]);
    set_field(dut->cfg_tb_depth, 16 * ctx, 16, config.tb_depth[ctx]);
    set_field(dut->cfg_xlate_base, 28 * ctx, 28, 0);
  }
  dut->cfg_beat_cap = config.beat_cap;
  dut->cfg_xlate_enable = 0;
  dut->xlate_inval_valid = 0;
  dut->xlate_inval_mask = 0;
  config_dirty_ = false;
}

void SliceEnv::drive_request() {
  Vdut* dut = bench.dut();
  uint32_t view = blocked_history_.size() >= size_t(traffic.blocked_delay) ? blocked_history_.front() : 0;

  if (!presenting_ && enable_ && !queue_.empty() && chance(traffic.valid_rate)) {
    for (auto it = queue_.begin(); it != queue_.end(); ++it) {
      Request& request = records_[*it].request;
      if ((view >> request.ctx) & 1) continue;
      int id = request.miss_id;
      if (id >= 0) {
        if ((busy_ids_[request.l1] >> id) & 1) continue;
      } else {
        for (int probe = 0; probe < kMissIds; probe++) {
          int candidate = (next_id_[request.l1] + probe) % kMissIds;
          if (!((busy_ids_[request.l1] >> candidate) & 1)) {
            id = candidate;
            break;
          }
        }
        if (id < 0) continue;
        next_id_[request.l1] = (id + 1) % kMissIds;
      }
      request.miss_id = id;
      busy_ids_[request.l1] |= 1u << id;
      presenting_ = true;
      presented_ = *it;
      queue_.erase(it);
      break;
    }
  }

  std::array<uint32_t, kReqWords> words{};
  if (presenting_) {
    const Request& request = records_[presented_].request;
    pack(words, kReqL1, request.l1);
    pack(words, kReqMissId, uint32_t(request.miss_id));
    pack(words, kReqSlot, request.slot);
    pack(words, kReqVersion, request.version);
    pack(words, kReqCtx, request.ctx);
    pack(words, kReqComp, request.comp);
    pack(words, kReqClear, request.clear);
    pack(words, kReqTile, request.tile);
    pack(words, kReqLine, request.line);
    pack(words, kReqSector, request.sector);
    pack(words, kReqMetaAddr, request.meta_addr);
    pack(words, kReqMetaNibble, request.meta_nibble);
    pack(words, kReqOutdated, request.outdated);
  }
  dut->s_req_valid = presenting_;
  for (int word = 0; word < kReqWords; word++) dut->s_req_data[word] = words[word];
}

void SliceEnv::drive_axi() {
  Vdut* dut = bench.dut();
  bool live = reset_remaining_ == 0;
  const ctc::AxiR& beat = memory.r();
  dut->m_axi_arready = live && memory.ar_ready();
  dut->m_axi_rvalid = live && beat.valid;
  dut->m_axi_rid = beat.id;
  for (int word = 0; word < ctc::kBeatWords; word++) dut->m_axi_rdata[word] = beat.data[word];
  dut->m_axi_rresp = beat.resp;
  dut->m_axi_rlast = beat.last;
}

void SliceEnv::step() {
  Vdut* dut = bench.dut();
  uint64_t now = bench.cycle();
  bool in_reset = reset_remaining_ > 0;

  dut->rst_n = !in_reset;
  // the scrubber is not modelled here, so no sweep step is offered
  dut->sweep_valid = 0;
  dut->sweep_index = 0;
  dut->enable = enable_;
  if (config_dirty_) drive_config();

  // commit broadcast, one per clock
  dut->bcast_valid = 0;
  if (enable_ && !in_reset && !bcasts_.empty()) {
    auto [slot, version] = bcasts_.front();
    bcasts_.pop_front();
    const Descriptor& descriptor = slots_.at(slot);
    std::array<uint32_t, kDescWords> words{};
    pack(words, kDescEnable, 1);
    pack(words, kDescBase, descriptor.base >> 12);
    pack(words, kDescPitch, descriptor.pitch);
    pack(words, kDescTexel, descriptor.texel);
    pack(words, kDescComp, descriptor.comp);
    pack(words, kDescMeta, descriptor.meta_base >> 12);
    pack(words, kDescCtx, descriptor.ctx);
    pack(words, kDescClear, descriptor.clear);
    pack(words, kDescVersion, version);
    dut->bcast_valid = 1;
    dut->bcast_slot = slot;
    for (int word = 0; word < kDescWords; word++) dut->bcast_desc[word] = words[word];
    versions_[slot] = version;
    version_generation_[slot << 8 | version] = generation_;
    last_commit_[slot] = now;
  }

  if (in_reset) {
    dut->s_req_valid = 0;
  } else {
    drive_request();
  }
  dut->m_fill_ready = !in_reset && chance(traffic.fill_ready_rate);
  drive_axi();
  bench.settle();

  // outputs before the edge
  bool reset_held = in_reset && reset_held_ > 0;
  if (reset_held) {
    if (dut->m_fill_valid || dut->m_axi_arvalid || dut->s_req_ready || dut->m_axi_rready) {
      fail("a valid or ready output is high while rst_n is low (Clocking and reset)");
    }
  } else if (!in_reset && !enable_) {
    if (dut->s_req_ready || dut->m_axi_arvalid || dut->m_fill_valid || dut->m_axi_rready) {
      fail("a valid or ready output is high before the initialization walk has ended (Clocking and reset)");
    }
  } else if (enable_ && !dut->m_axi_rready) {
    fail("m_axi_rready low while the block is initialized (Memory reads)");
  }

  if (!in_reset && !init_seen_) {
    if (dut->init_done) {
      init_seen_ = true;
    } else if (now - release_cycle_ == kInitLimit + 1) {
      fail("init_done still low 2048 clocks after rst_n rose (Clocking and reset)");
    }
  }

  // fill output, held payload under backpressure
  std::array<uint32_t, kFillWords> fill_words;
  for (int word = 0; word < kFillWords; word++) fill_words[word] = dut->m_fill_data[word];
  if (fill_stalled_ && !in_reset) {
    if (!dut->m_fill_valid) {
      fail("m_fill_valid dropped before the fill was taken (Handshake rules)");
    } else if (fill_words != stalled_fill_) {
      fail("m_fill_data changed while m_fill_valid waited for ready (Handshake rules)");
    }
  }
  bool fill_taken = !in_reset && dut->m_fill_valid && dut->m_fill_ready;
  fill_stalled_ = !in_reset && dut->m_fill_valid && !dut->m_fill_ready;
  stalled_fill_ = fill_words;

  bool request_taken = !in_reset && presenting_ && dut->s_req_ready;

  // statistics and error pulses
  if (!in_reset) {
    if (dut->stat_hit) stat_hits_[dut->stat_ctx]++;
    if (dut->stat_miss) stat_misses_[dut->stat_ctx]++;
    if (dut->fill_stat_beat) stat_beats_[dut->fill_stat_ctx]++;
    err_read_ += dut->err_read;
    err_meta_read_ += dut->err_meta_read;
    err_decode_ += dut->err_decode;
  }

  if (enable_) {
    blocked_now_ = dut->ctx_blocked;
    for (int ctx = 0; ctx < kContexts; ctx++) blocked_clocks_[ctx] += (blocked_now_ >> ctx) & 1;
    blocked_history_.push_back(blocked_now_);
    while (blocked_history_.size() > size_t(traffic.blocked_delay)) blocked_history_.pop_front();
  } else {
    blocked_now_ = 0;
  }

  // memory, then the handshakes of this edge
  if (in_reset) {
    memory.reset();
  } else {
    ctc::AxiAr ar;
    ar.valid = dut->m_axi_arvalid;
    ar.id = dut->m_axi_arid;
    ar.addr = dut->m_axi_araddr;
    ar.len = dut->m_axi_arlen;
    ar.size = dut->m_axi_arsize;
    ar.burst = dut->m_axi_arburst;
    ar.cache = dut->m_axi_arcache;
    ar.prot = dut->m_axi_arprot;
    memory.clock(now, ar, dut->m_axi_rready);
    if (!memory.violation().empty() && !memory_flagged_) {
      memory_flagged_ = true;
      fail("AXI4 read rules: " + memory.violation() + " (Memory reads)");
    }
  }

  if (request_taken) {
    Record& record = records_[presented_];
    record.accepted = now;
    const Request& request = record.request;
    pending_[key_of(request.l1, uint32_t(request.miss_id))] = presented_;
    waiting_tiles_[request.tile]++;
    if (request.comp) waiting_meta_[request.meta_line()]++;
    accepted_[request.ctx]++;
    presenting_ = false;
    last_progress_ = now;
  }
  if (fill_taken) take_fill(fill_words);

  bool init_done = dut->init_done;
  if (!bench.tick()) fail("a bound checker assertion failed");

  enable_ = !in_reset && init_done;
  if (enable_ && enable_cycle_ < release_cycle_) enable_cycle_ = now + 1;
  if (in_reset) {
    reset_held_++;
    reset_remaining_--;
    enable_cycle_ = 0;
  } else {
    reset_held_ = 0;
  }

  bool busy = outstanding() > 0 || !memory.idle();
  if (!busy || in_reset) {
    last_progress_ = now;
  } else if (now - last_progress_ > traffic.watchdog && !stalled_) {
    stalled_ = true;
    fail("watchdog: no request taken, fill, read or beat for " + std::to_string(traffic.watchdog) +
         " clocks with " + std::to_string(outstanding()) + " requests outstanding");
  }
}

void SliceEnv::take_fill(const std::array<uint32_t, kFillWords>& words) {
  uint64_t now = bench.cycle();
  last_progress_ = now;
  uint32_t l1 = uint32_t(unpack(words, kFillL1));
  uint32_t miss_id = uint32_t(unpack(words, kFillMissId));
  bool error = unpack(words, kFillError);

  auto found = pending_.find(key_of(l1, miss_id));
  if (found == pending_.end()) {
    fail("fill for L1 " + std::to_string(l1) + " miss " + std::to_string(miss_id) +
         " with no request outstanding (answered twice or never asked)");
    return;
  }
  Record& record = records_[found->second];
  pending_.erase(found);
  const Request& request = record.request;
  busy_ids_[l1] &= ~(1u << miss_id);
  if (--waiting_tiles_[request.tile] == 0) waiting_tiles_.erase(request.tile);
  if (request.comp && --waiting_meta_[request.meta_line()] == 0) waiting_meta_.erase(request.meta_line());

  record.answered = now;
  record.error = error;
  for (int byte = 0; byte < kSectorBytes; byte++) {
    record.data[byte] = uint8_t(field(words, kFillDataLsb + 8 * byte, 8));
  }

  std::vector<Sector> candidates;
  bool decodable = expected_sector(record, candidates);
  if (!decodable) decode_errors_expected_++;

  if (error) {
    if (!decodable || error_allowed(record)) return;
    fail("stimulus " + describe(request) + ": expected its sector, seen an error with no failed read of the tile (" +
         (request.comp ? "Lossless format" : "Memory reads") + ")");
    return;
  }
  if (!decodable) {
    fail("stimulus " + describe(request) +
         ": expected an error for a reserved code or an oversized payload, seen data (Lossless format)");
    return;
  }
  for (const auto& candidate : candidates) {
    if (candidate == record.data) return;
  }
  const Sector& expected = candidates.back();
  int byte = 0;
  while (byte < kSectorBytes && expected[byte] == record.data[byte]) byte++;
  char text[120];
  std::snprintf(text, sizeof text, ": expected sector data (byte %d = 0x%02x), seen 0x%02x", byte, expected[byte],
                record.data[byte]);
  fail("stimulus " + describe(request) + text + (request.comp ? " (Lossless format)" : " (Surface layout, Versions)"));
}

void SliceEnv::issue_read(const ctc::AxiReadRecord& read) {
  uint64_t now = bench.cycle();
  last_progress_ = now;

  ReadInfo info;
  info.serial = read.serial;
  info.id = read.id;
  info.addr = read.addr;
  info.beats = read.beats;
  info.issued = now;
  info.error_beat = read.error_beat;

  // an entry that waits on another entry's metadata line has queued its whole-tile read before
  // it knew the code, so that read may leave after a constant tile's requests were answered
  uint32_t tile = uint32_t(read.addr >> 8);
  auto known = tile_request_.find(tile);
  bool trailing = (read.addr & 0xFF) == 0 && read.beats == 8 && known != tile_request_.end() && known->second.comp;
  bool tile_read = (read.addr & 0xFF) == 0 && (waiting_tiles_.count(tile) || trailing);
  if (tile_read) {
    info.tile = tile;
    info.ctx = tile_ctx_[tile];
    const Request& first = tile_request_[tile];
    if (first.comp) {
      int code = meta_code(first);
      bool sized = read.beats == 8 || (code >= 1 && code <= 7 && read.beats == uint32_t(code));
      if (!sized) {
        fail("compressed tile " + hex(read.addr) + " with code " + std::to_string(code) + " read as " +
             std::to_string(read.beats) + " beats (Memory reads)");
      }
    } else if (read.beats != 8) {
      fail("raw tile " + hex(read.addr) + " read as " + std::to_string(read.beats) +
           " beats, expected one 8-beat burst (Memory reads)");
    }
  } else if (read.beats == 1 && waiting_meta_.count(read.addr)) {
    info.meta = true;
    info.ctx = meta_ctx_[read.addr];
  } else {
    fail("read of " + std::to_string(read.beats) + " beats at " + hex(read.addr) + " under ID " +
         std::to_string(read.id) + " with no request waiting on it (Memory reads)");
  }

  // entries in use seen from the IDs in flight
  id_reads_[read.id]++;
  ids_[info.ctx].insert(read.id);
  uint32_t in_use = uint32_t(ids_[info.ctx].size());
  if (in_use > peak_ids_[info.ctx]) peak_ids_[info.ctx] = in_use;
  if (in_use > config.quota[info.ctx]) {
    fail("context " + std::to_string(info.ctx) + " has " + std::to_string(in_use) +
         " entries reading, above its quota of " + std::to_string(config.quota[info.ctx]) +
         " (MSHR quotas and floors)");
  }
  uint32_t claimed = 0;
  for (int ctx = 0; ctx < kContexts; ctx++) {
    claimed += std::max<uint32_t>(uint32_t(ids_[ctx].size()), config.reserve(ctx));
  }
  if (claimed > kEntries) {
    fail("context " + std::to_string(info.ctx) + " allocated into the floors of other contexts (" +
         std::to_string(claimed) + " entries claimed, MSHR quotas and floors)");
  }

  // two reads of one tile in flight whose requests all could have merged
  if (tile_read && !tile_request_[tile].comp) {
    for (const auto& other : reads_) {
      if (other.meta || other.tile != tile || other.finished != kNever || other.error_beat >= 0) continue;
      auto commit = last_commit_.find(tile_request_[tile].slot);
      if (commit != last_commit_.end() && commit->second + kCommitSettle >= other.issued) continue;
      bool mergeable = true;
      bool any = false;
      for (const auto& entry : pending_) {
        const Request& waiting = records_[entry.second].request;
        if (waiting.tile != tile) continue;
        any = true;
        const Request& first = tile_request_[tile];
        if (waiting.outdated || waiting.slot != first.slot || waiting.version != versions_[waiting.slot]) {
          mergeable = false;
        }
      }
      if (any && mergeable) {
        fail("tile " + hex(read.addr) + " read again under ID " + std::to_string(read.id) + " while ID " +
             std::to_string(other.id) + " still reads it for the same slot and version (Where requests meet)");
      }
      break;
    }
  }

  read_index_[read.serial] = reads_.size();
  reads_.push_back(info);
  if (on_read) on_read(info);
}

void SliceEnv::beat_read(const ctc::AxiReadRecord& read, uint32_t beat) {
  uint64_t now = bench.cycle();
  last_progress_ = now;
  auto found = read_index_.find(read.serial);
  if (found == read_index_.end()) return;
  ReadInfo& info = reads_[found->second];
  beats_[info.ctx]++;
  if (int(beat) == info.error_beat) {
    info.error_at = now;
    if (info.meta) {
      errored_meta_reads_++;
    } else {
      errored_data_reads_++;
    }
  }
  if (beat + 1 == info.beats) {
    info.finished = now;
    read_index_.erase(found);
    if (--id_reads_[info.id] == 0) {
      id_reads_.erase(info.id);
      ids_[info.ctx].erase(info.id);
    }
  }
  if (on_beat) on_beat(info, beat);
}

void SliceEnv::run(uint64_t clocks) {
  for (uint64_t clock = 0; clock < clocks; clock++) step();
}

bool SliceEnv::wait_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t clock = 0; !done(); clock++) {
    if (stalled_) return false;
    if (clock >= limit) {
      fail("no completion within " + std::to_string(limit) + " clocks, " + std::to_string(outstanding()) +
           " requests outstanding");
      stalled_ = true;
      return false;
    }
    step();
  }
  return true;
}

bool SliceEnv::drain(uint64_t limit) {
  bool done = wait_until([this] { return outstanding() == 0 && memory.idle() && bcasts_.empty(); }, limit);
  run(64);
  return done;
}

void SliceEnv::check_counters() {
  for (int ctx = 0; ctx < kContexts; ctx++) {
    if (stat_hits_[ctx] + stat_misses_[ctx] != accepted_[ctx]) {
      fail("context " + std::to_string(ctx) + ": " + std::to_string(accepted_[ctx]) +
           " requests taken, expected as many stat_hit and stat_miss pulses, seen " +
           std::to_string(stat_hits_[ctx]) + " and " + std::to_string(stat_misses_[ctx]) + " (Statistics)");
    }
    if (stat_beats_[ctx] != beats_[ctx]) {
      fail("context " + std::to_string(ctx) + ": " + std::to_string(beats_[ctx]) +
           " beats received, expected as many fill_stat_beat pulses, seen " + std::to_string(stat_beats_[ctx]) +
           " (Statistics)");
    }
  }
  if ((errored_data_reads_ > 0) != (err_read_ > 0)) {
    fail(std::to_string(errored_data_reads_) + " data reads failed, seen " + std::to_string(err_read_) +
         " err_read pulses (Memory reads)");
  }
  if ((errored_meta_reads_ > 0) != (err_meta_read_ > 0)) {
    fail(std::to_string(errored_meta_reads_) + " metadata reads failed, seen " + std::to_string(err_meta_read_) +
         " err_meta_read pulses (Memory reads)");
  }
  if ((decode_errors_expected_ > 0) != (err_decode_ > 0)) {
    fail(std::to_string(decode_errors_expected_) + " requests of undecodable tiles answered, seen " +
         std::to_string(err_decode_) + " err_decode pulses (Lossless format)");
  }
}

uint32_t SliceEnv::reads_of(uint32_t tile) const {
  uint32_t count = 0;
  for (const auto& read : reads_) count += !read.meta && read.tile == tile;
  return count;
}

uint32_t SliceEnv::reads_of_meta(uint64_t line) const {
  uint32_t count = 0;
  for (const auto& read : reads_) count += read.meta && read.addr == line;
  return count;
}

}  // namespace l2
