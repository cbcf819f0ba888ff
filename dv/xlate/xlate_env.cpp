#include "xlate_env.h"

#include <algorithm>
#include <cinttypes>
#include <cstdlib>

namespace xlate {

Env::Env(uint32_t seed, const char* name) : bench_(seed), name_(name), failures_(name, 8), memory_(seed ^ 0x7a11u) {
  for (int ctx = 0; ctx < kContexts; ctx++) {
    tables_[ctx].push_back(TableSet());
    epoch_start_[ctx].push_back(0);
  }
  tracing_ = std::getenv("XLATE_TRACE") != nullptr;
}

void Env::trace(const std::string& message) const {
  if (tracing_) std::printf("    %" PRIu64 ": %s\n", bench_.cycle(), message.c_str());
}

void Env::set_page_valid(int ctx, uint32_t page, bool valid) {
  Space& space = spaces_[ctx];
  for (size_t index = 0; index < space.pages.size(); index++) {
    if (space.pages[index] == page) space.page_valid[index] = valid;
  }
}

// virtual space

void Env::build_space(int ctx, int regions, int pages, double invalid_regions, double invalid_pages) {
  Space& space = spaces_[ctx];
  space = Space();
  std::set<uint32_t> used;
  while (static_cast<int>(space.regions.size()) < regions) {
    // virtual addresses stay below the table region too, as they pass unchanged with translation off
    uint32_t region = bench_.below(kLevelEntries);
    if ((region >> 8) == 0xf) region &= 0x7ff;
    if (!used.insert(region).second) continue;
    space.regions.push_back(region);
    space.region_valid.push_back(space.regions.size() == 1 || !bench_.chance(invalid_regions));
  }

  // pages cluster in each region, so one walk beat often holds several valid entries
  std::vector<uint32_t> cluster;
  for (int index = 0; index < regions; index++) cluster.push_back(bench_.below(kLevelEntries - 64));
  used.clear();
  while (static_cast<int>(space.pages.size()) < pages) {
    int index = static_cast<int>(bench_.below(regions));
    uint32_t entry = cluster[index] + bench_.below(bench_.chance(0.7) ? 16 : 64);
    uint32_t page = space.regions[index] << 12 | entry;
    if (!used.insert(page).second) continue;
    space.pages.push_back(page);
    space.page_valid.push_back(!bench_.chance(invalid_pages));
  }
}

void Env::build_tables(int ctx, Rewrite rewrite) {
  const TableSet old = tables_[ctx].back();
  const Space& space = spaces_[ctx];
  TableSet set;
  bool fresh = rewrite == kFresh || old.base == 0;
  if (rewrite == kKeep && !fresh) {
    tables_[ctx].back() = old;
    return;
  }
  if (rewrite == kInPlace && !fresh) set = old;
  set.enable = old.enable;
  set.base = fresh ? memory_.allocate() : old.base;
  if (rewrite == kNewLevel2) set.level2_tables.clear();

  for (size_t index = 0; index < space.regions.size(); index++) {
    uint32_t region = space.regions[index];
    uint64_t address = set.base + 8ull * region;
    if (!space.region_valid[index]) {
      memory_.write(set, address, memory_.invalid_entry());
      continue;
    }
    if (!set.level2_tables.count(region)) set.level2_tables[region] = memory_.allocate();
    memory_.write(set, address, memory_.level1_entry(set.level2_tables[region]));
  }
  for (size_t index = 0; index < space.pages.size(); index++) {
    uint32_t page = space.pages[index];
    auto table = set.level2_tables.find(page >> 12);
    if (table == set.level2_tables.end()) continue;
    uint64_t address = table->second + 8ull * (page & 0xfff);
    uint64_t value = space.page_valid[index] ? memory_.level2_entry(memory_.data_page()) : memory_.invalid_entry();
    memory_.write(set, address, value);
  }
  tables_[ctx].back() = set;
}

void Env::configure(int ctx, bool enable, Rewrite rewrite) {
  build_tables(ctx, rewrite);
  tables_[ctx].back().enable = enable;
}

uint64_t Env::tile_address(uint32_t page) {
  return (static_cast<uint64_t>(page) << 16 | static_cast<uint64_t>(bench_.below(256)) << 8) & kAddressMask;
}

uint32_t Env::pick_page(int ctx, bool mapped) {
  const Space& space = spaces_[ctx];
  std::vector<uint32_t> choices;
  for (size_t index = 0; index < space.pages.size(); index++) {
    uint32_t region = space.pages[index] >> 12;
    bool region_valid = false;
    for (size_t r = 0; r < space.regions.size(); r++) {
      if (space.regions[r] == region) region_valid = space.region_valid[r];
    }
    if (!mapped || (region_valid && space.page_valid[index])) choices.push_back(space.pages[index]);
  }
  if (choices.empty()) return space.pages.empty() ? 0 : space.pages[0];
  return choices[bench_.below(static_cast<uint32_t>(choices.size()))];
}

void Env::drive_config() {
  Vdut* dut = bench_.dut();
  uint32_t enables = 0;
  for (int ctx = 0; ctx < kContexts; ctx++) {
    const TableSet& set = tables_[ctx].back();
    if (set.enable) enables |= 1u << ctx;
    wide_port::set_field(dut->cfg_xlate_base, 28 * ctx, 28, set.base >> 12);
  }
  dut->cfg_xlate_enable = static_cast<uint8_t>(enables);
}

// invalidation

void Env::invalidate(uint8_t mask, Rewrite rewrite, bool toggle_enable) {
  pulse_requested_ = true;
  pulse_mask_ = mask;
  pulse_rewrite_ = rewrite;
  pulse_toggle_ = toggle_enable;
}

void Env::apply_pulse() {
  Vdut* dut = bench_.dut();
  uint64_t clock = now();
  pulse_requested_ = false;
  pulse_count_++;
  trace(text("pulse mask %02x rewrite %d toggle %d", pulse_mask_, pulse_rewrite_, pulse_toggle_));
  for (int ctx = 0; ctx < kContexts; ctx++) {
    if (!((pulse_mask_ >> ctx) & 1)) continue;
    if (pulse_rewrite_ != kKeep) {
      Space& space = spaces_[ctx];
      for (size_t index = 0; index < space.page_valid.size(); index++) {
        if (bench_.chance(knobs.flip_rate)) space.page_valid[index] = !space.page_valid[index];
      }
      for (size_t index = 1; index < space.region_valid.size(); index++) {
        if (bench_.chance(knobs.flip_rate / 4)) space.region_valid[index] = !space.region_valid[index];
      }
    }
    tables_[ctx].push_back(tables_[ctx].back());
    build_tables(ctx, pulse_rewrite_);
    if (pulse_toggle_) tables_[ctx].back().enable = !tables_[ctx].back().enable;
    epoch_start_[ctx].push_back(clock);
    level1_loaded_[ctx].clear();
    mapped_seen_[ctx].clear();
    for (Entry& entry : entries_) {
      if (entry.live && entry.ctx == ctx) entry.must_fail = false;
    }

    // a walk answer in the last two clocks may be discarded or used
    for (FaultRecord& record : records_) {
      if (record.ctx == ctx && record.clock + 2 >= clock) record.ambiguous = true;
    }
  }
  exact_walks_ = false;

  inval_reads_.clear();
  inval_optional_.clear();
  for (int id = 0; id < kIds; id++) {
    const Entry& entry = entries_[id];
    if (entry.live && entry.tile == kLeft && entry.left_translated && ((pulse_mask_ >> entry.ctx) & 1)) {
      inval_reads_.insert(id);
    }
  }
  inval_pending_ = true;
  inval_mask_ = pulse_mask_;
  inval_clock_ = clock;
  inval_settled_ = clock;
  dut->inval_valid = 1;
  dut->inval_mask = pulse_mask_;
}

bool Env::ambiguous_beat(int ctx, int epoch) const {
  return epoch + 1 < static_cast<int>(epoch_start_[ctx].size()) && epoch_start_[ctx][epoch + 1] == now();
}

// reset

void Env::reset(int clocks) {
  Vdut* dut = bench_.dut();
  bool busy = false;
  for (const Entry& entry : entries_) busy |= entry.live;
  if (busy) exact_walks_ = false;

  dut->rst_n = 0;
  dut->enable = 0;
  dut->s_rd_valid = 0;
  dut->s_beat_valid = 0;
  dut->inval_valid = 0;
  dut->inval_mask = 0;
  dut->m_rd_ready = 0xff;
  drive_config();
  for (int clock = 0; clock < clocks; clock++) {
    bench_.settle();
    if (clock > 0) {
      if (dut->s_rd_ready) fail("s_rd_ready high in reset");
      if (dut->m_rd_valid || dut->m_beat_valid || dut->m_fault_valid) fail("m_rd, m_beat or m_fault valid in reset");
      if (dut->inval_done || dut->fault_valid || dut->walk_valid) fail("inval_done, fault_valid or walk_valid in reset");
      if (dut->id_hold) fail("id_hold set in reset");
    }
    if (!bench_.tick()) fail("assertion failed in reset");
  }

  trace("reset ends");
  for (Entry& entry : entries_) entry = Entry();
  for (int ctx = 0; ctx < kContexts; ctx++) {
    mshr_queue_[ctx].clear();
    port_queue_[ctx].clear();
    level1_loaded_[ctx].clear();
    mapped_seen_[ctx].clear();
  }
  for (auto& queue : bus_) queue.clear();
  walks_.clear();
  records_.clear();
  inval_reads_.clear();
  inval_optional_.clear();
  inval_pending_ = false;
  pulse_requested_ = false;
  beat_valid_ = false;
  ready_ = 0xff;
  id_hold_seen_ = 0;
  dut->rst_n = 1;
  dut->enable = 1;
}

// MSHR side

int Env::free_id(int ctx) {
  int first = 0;
  int span = kIds;
  if (knobs.ids_per_ctx > 0) {
    first = ctx * knobs.ids_per_ctx;
    span = knobs.ids_per_ctx;
  }
  int start = static_cast<int>(bench_.below(span));
  for (int offset = 0; offset < span; offset++) {
    int id = first + (start + offset) % span;
    if (!entries_[id].live) return id;
  }
  return -1;
}

int Env::read(int ctx, uint64_t address, bool meta, bool tile, int length, int gap) {
  int id = free_id(ctx);
  if (id < 0) return -1;
  Entry& entry = entries_[id];
  entry = Entry();
  entry.live = true;
  entry.ctx = ctx;
  entry.has_meta = meta;
  entry.has_tile = tile;
  entry.meta_address = (mix(now() * 977 + id) & 0x7fffffffe0ull);
  entry.va = address;
  entry.length = length;
  if (meta) mshr_queue_[ctx].push_back(id);
  if (tile) {
    entry.tile = kTileQueued;
    if (meta && gap > 0) {
      entry.tile_release = now() + gap;
    } else {
      entry.tile_release = UINT64_MAX;
      mshr_queue_[ctx].push_back(id);
    }
  }
  return id;
}

void Env::release_tiles() {
  for (int id = 0; id < kIds; id++) {
    Entry& entry = entries_[id];
    if (!entry.live || entry.tile != kTileQueued || entry.tile_release == UINT64_MAX) continue;
    if (entry.tile_release <= now() && entry.meta_presented) {
      entry.tile_release = UINT64_MAX;
      mshr_queue_[entry.ctx].push_back(id);
    }
  }
}

void Env::generate() {
  if (!bench_.chance(knobs.generate_rate) || !knobs.active) return;
  int ctx;
  do {
    ctx = static_cast<int>(bench_.below(kContexts));
  } while (!((knobs.active >> ctx) & 1));
  double kind = bench_.below(1000) / 1000.0;
  bool meta = kind < knobs.meta_share + knobs.meta_only_share;
  bool tile = kind >= knobs.meta_only_share;
  uint64_t address;
  if (tables_[ctx].back().enable && !spaces_[ctx].pages.empty()) {
    address = tile_address(pick_page(ctx, false));
  } else {
    address = tile_address(memory_.data_page());
  }
  int length = bench_.chance(knobs.short_tile_share) ? static_cast<int>(bench_.below(7)) : 7;
  int gap = bench_.chance(knobs.back_to_back_share) ? 0 : 1 + static_cast<int>(bench_.below(knobs.tile_gap));
  read(ctx, address, meta, tile, length, gap);
}

void Env::take_read(int id, int ctx, uint64_t address, int length, bool meta) {
  Vdut* dut = bench_.dut();
  Entry& entry = entries_[id];
  taken_count_++;
  bool pass = true;
  if (meta) {
    entry.meta_presented = true;
  } else {
    entry.translated = tables_[ctx].back().enable;
    if (entry.translated) {
      entry.tile = kParked;
      entry.taken = now();
      entry.take_epoch = static_cast<int>(tables_[ctx].size()) - 1;
      translated_count_++;
      pass = false;
    } else {
      entry.tile = kLeft;
      entry.left = now();
      entry.left_translated = false;
    }
  }
  pass_through_ = false;
  trace(text("take ID %d ctx %d %s %010" PRIx64 "%s", id, ctx, meta ? "meta" : "tile", address,
             pass ? "" : " parked"));
  if (!pass) return;

  pass_count_++;
  bool same = dut->m_rd_valid && dut->m_rd_id == id && dut->m_rd_addr == address && dut->m_rd_len == length &&
              dut->m_rd_ctx == ctx;
  if (!same) {
    fail(text("%s read of ID %d (context %d, address %010" PRIx64 ") not on m_rd unchanged in the clock it was taken",
              meta ? "metadata" : "untranslated tile", id, ctx, address));
    return;
  }
  pass_through_ = true;
  MemoryRead read;
  read.id = id;
  read.ctx = ctx;
  read.address = address;
  read.length = length;
  read.meta = meta;
  read.tile = !meta;
  port_queue_[ctx].push_back(read);
}

// reads of the unit itself on m_rd

void Env::own_read() {
  Vdut* dut = bench_.dut();
  if (!dut->m_rd_valid || pass_through_) return;
  int id = dut->m_rd_id;
  int ctx = dut->m_rd_ctx;
  uint64_t address = dut->m_rd_addr;
  int length = dut->m_rd_len;
  if (!((ready_ >> ctx) & 1)) {
    fail(text("m_rd shown for context %d whose m_rd_ready is low", ctx));
    return;
  }
  if (s_rd_ready_seen_) fail(text("s_rd_ready %02x high in a clock in which m_rd carries a read of the unit", s_rd_ready_seen_));
  const Entry& entry = entries_[id];
  if (!entry.live || entry.tile != kParked) {
    fail(text("m_rd read at %010" PRIx64 " under ID %d, which has no tile read waiting in the unit", address, id));
    return;
  }
  if (ctx != entry.ctx) {
    fail(text("m_rd read under ID %d with context %d, its entry is of context %d", id, ctx, entry.ctx));
    return;
  }
  if (address >= kTableRegion) {
    walk_read(id, ctx, address, length);
  } else {
    tile_leaves(id, ctx, address, length);
  }
}

void Env::walk_read(int id, int ctx, uint64_t address, int length) {
  Entry& entry = entries_[id];
  if (length != 0 || (address & 31)) {
    fail(text("walk read under ID %d at %010" PRIx64 " with ARLEN %d", id, address, length));
    return;
  }
  int current = static_cast<int>(tables_[ctx].size()) - 1;
  int walk = -1;
  int level = 0;
  uint64_t entry_address = 0;

  // The level-2 read of a walk whose level-1 read returned. A walk discarded by a pulse may still
  // send it, but a new walk of the same page that found the level-1 entry cached sends the same
  // address, so the discarded walk is taken only when no walk of the current tables fits.
  int waiting = -1;
  for (int index = static_cast<int>(walks_.size()) - 1; index >= 0; index--) {
    Walk& candidate = walks_[index];
    if (candidate.id == id && !candidate.finished && candidate.waiting_level2 &&
        (candidate.level2_address & ~31ull) == address) {
      waiting = index;
      break;
    }
  }
  bool fresh_fits = false;
  if (waiting >= 0 && walks_[waiting].epoch != current && tables_[ctx][current].enable) {
    Translation translation = tables_[ctx][current].translate(entry.va);
    fresh_fits = translation.outcome != kLevel1Invalid && (translation.level2_address & ~31ull) == address &&
                 level1_loaded_[ctx].count(level1_index(entry.va));
  }
  if (waiting >= 0 && !fresh_fits) {
    walk = waiting;
    level = 2;
    entry_address = walks_[waiting].level2_address;
    walks_[waiting].waiting_level2 = false;
  }

  // Otherwise a new walk, of the tables in force at some clock since the read was taken. Where
  // the tables were rewritten in place, the address of a walk made before the pulse can equal
  // that of a new one, and such a walk may be taken either way.
  if (walk < 0) {
    int matched = -1;
    bool older = false;
    for (int epoch = current; epoch >= entry.take_epoch; epoch--) {
      const TableSet& set = tables_[ctx][epoch];
      if (!set.enable) continue;
      Translation translation = set.translate(entry.va);
      int found = 0;
      uint64_t found_address = 0;
      if ((translation.level1_address & ~31ull) == address) {
        found = 1;
        found_address = translation.level1_address;
      } else if (translation.outcome != kLevel1Invalid && (translation.level2_address & ~31ull) == address) {
        found = 2;
        found_address = translation.level2_address;
      }
      if (!found) continue;
      if (matched < 0) {
        matched = epoch;
        level = found;
        entry_address = found_address;
      } else {
        older = true;
      }
    }
    if (matched >= 0) {
      Walk started;
      started.ctx = ctx;
      started.page = page_number(entry.va);
      started.id = id;
      started.epoch = matched;
      started.ambiguous = older;
      started.started = now();
      if (matched == current && !older) {
        if (level == 2 && !level1_loaded_[ctx].count(level1_index(entry.va))) {
          fail(text("level-2 walk read of context %d page %06x with no level-1 read of its region since the last "
                    "invalidation or reset",
                    ctx, started.page));
        }
        int busy = 0;
        for (const Walk& other : walks_) {
          if (other.finished || other.ambiguous || other.ctx != ctx || other.epoch != current) continue;
          busy++;
          if (other.page == started.page) {
            fail(text("second walk of context %d page %06x (ID %d) while the walk of ID %d is in flight", ctx,
                      started.page, id, other.id));
          }
        }
        if (busy >= 2) fail(text("third walk of context %d in flight (page %06x, ID %d)", ctx, started.page, id));
      }
      walks_.push_back(started);
      walk = static_cast<int>(walks_.size()) - 1;

      // a read that may belong to a discarded walk seen before is not counted as a walk
      if (waiting < 0) walks_seen_[ctx]++;
    }
  }

  if (walk < 0) {
    Translation translation = tables_[ctx][current].translate(entry.va);
    fail(text("walk read at %010" PRIx64 " under ID %d (context %d, VA %010" PRIx64
              ") is no entry address of its page, level-1 entry at %010" PRIx64,
              address, id, ctx, entry.va, translation.level1_address));
    return;
  }
  trace(text("walk read ID %d ctx %d page %06x level %d at %010" PRIx64 " walk %d epoch %d", id, ctx,
             walks_[walk].page, level, address, walk, walks_[walk].epoch));
  walks_[walk].reads_out++;
  entry.walk_reads++;
  walk_reads_.push_back(WalkRead{now(), id, ctx, level, address, walk, walks_[walk].page, 0});

  MemoryRead read;
  read.id = id;
  read.ctx = ctx;
  read.address = address;
  read.length = 0;
  read.walk = walk;
  read.level = level;
  read.entry_address = entry_address;
  read.log = static_cast<int>(walk_reads_.size()) - 1;
  port_queue_[ctx].push_back(read);
}

void Env::tile_leaves(int id, int ctx, uint64_t address, int length) {
  Entry& entry = entries_[id];
  if (length != entry.length) {
    fail(text("tile read of ID %d left with ARLEN %d, taken with %d", id, length, entry.length));
    return;
  }
  if (now() <= entry.taken) fail(text("translated tile read of ID %d left in the clock it was taken", id));
  if (entry.must_fail) {
    fail(text("tile read of ID %d (VA %010" PRIx64 ") left the unit, but the walk it waited on faulted", id, entry.va));
  }

  int current = static_cast<int>(tables_[ctx].size()) - 1;
  const TableSet& set = tables_[ctx][current];
  Translation translation = set.translate(entry.va);
  bool good;
  if (!set.enable) {
    good = address == entry.va;
    entry.left_translated = false;
  } else {
    good = translation.outcome == kMapped && address == translation.pa;
    entry.left_translated = good;
  }

  // in the clock of a pulse, a read may still leave with the translation from before it
  if (!good && current > 0 && epoch_start_[ctx][current] == now()) {
    const TableSet& old = tables_[ctx][current - 1];
    Translation before = old.translate(entry.va);
    if (old.enable && before.outcome == kMapped && address == before.pa) {
      good = true;
      entry.left_translated = true;
      if (inval_pending_ && ((inval_mask_ >> ctx) & 1)) inval_reads_.insert(id);
    } else if (!old.enable && address == entry.va) {
      good = true;
    }
  }
  if (!good) {
    if (!set.enable) {
      fail(text("tile read of ID %d left at %010" PRIx64 ", translation is off so expected VA %010" PRIx64, id, address,
                entry.va));
    } else if (translation.outcome != kMapped) {
      fail(text("tile read of ID %d (context %d, VA %010" PRIx64 ") left at %010" PRIx64
                ", but its page has an invalid level-%d entry",
                id, ctx, entry.va, address, translation.outcome == kLevel1Invalid ? 1 : 2));
    } else {
      fail(text("tile read of ID %d (context %d, VA %010" PRIx64 ") left at %010" PRIx64 ", expected %010" PRIx64, id,
                ctx, entry.va, address, translation.pa));
    }
  }
  trace(text("tile ID %d leaves at %010" PRIx64, id, address));
  // A read that leaves in the clock of the pulse or the next may still be waited for, as the
  // unit can count it among those translated before the pulse.
  if (inval_pending_ && ((inval_mask_ >> ctx) & 1) && now() <= inval_clock_ + 1) inval_optional_.insert(id);
  if (now() == entry.taken + 1) hit_count_++;
  entry.tile = kLeft;
  entry.left = now();

  MemoryRead read;
  read.id = id;
  read.ctx = ctx;
  read.address = address;
  read.length = length;
  read.tile = true;
  port_queue_[ctx].push_back(read);
}

// beats

uint64_t Env::data_word(const MemoryRead& read, int beat, int word) const {
  return mix(read.address * 0x100000001b3ull + static_cast<uint64_t>(beat) * 131 + static_cast<uint64_t>(word) * 7 +
             static_cast<uint64_t>(read.id) * 0x10001ull) &
         0xffffffffull;
}

void Env::choose_beat() {
  Vdut* dut = bench_.dut();
  dut->s_beat_valid = 0;
  beat_valid_ = false;
  int candidates[kIds];
  int count = 0;
  for (int id = 0; id < kIds; id++) {
    if (!bus_[id].empty() && bus_[id].front().due <= now()) candidates[count++] = id;
  }
  if (count == 0 || !bench_.chance(knobs.beat_rate)) return;
  beat_id_ = candidates[bench_.below(static_cast<uint32_t>(count))];
  beat_valid_ = true;
  const MemoryRead& read = bus_[beat_id_].front();
  uint32_t words[kBeatWords];
  for (int word = 0; word < kBeatWords; word++) {
    words[word] = read.walk >= 0 ? static_cast<uint32_t>(read.words[word / 2] >> (32 * (word % 2)))
                                 : static_cast<uint32_t>(data_word(read, read.next_beat, word));
  }
  dut->s_beat_valid = 1;
  dut->s_beat_id = static_cast<uint8_t>(beat_id_);
  put_bits(dut->s_beat_data, 0, 256, words);
  dut->s_beat_error = read.next_beat == read.error_beat;
  dut->s_beat_last = read.next_beat == read.length;
}

void Env::beat() {
  Vdut* dut = bench_.dut();
  if (!beat_valid_) {
    if (dut->m_beat_valid) fail("m_beat_valid with no beat from the memory port");
    return;
  }
  MemoryRead& read = bus_[beat_id_].front();
  if (read.walk >= 0) {
    walk_beat(read);
  } else {
    data_beat(read);
  }
}

void Env::data_beat(MemoryRead& read) {
  Vdut* dut = bench_.dut();
  bool last = read.next_beat == read.length;
  bool error = read.next_beat == read.error_beat;
  uint32_t seen[kBeatWords];
  get_bits(dut->m_beat_data, 0, 256, seen);
  bool same = dut->m_beat_valid && dut->m_beat_id == read.id && dut->m_beat_error == error && dut->m_beat_last == last;
  for (int word = 0; word < kBeatWords; word++) {
    same = same && seen[word] == static_cast<uint32_t>(data_word(read, read.next_beat, word));
  }
  if (!same) {
    fail(text("beat %d of the %s read of ID %d not on m_beat unchanged in its clock", read.next_beat,
              read.meta ? "metadata" : "tile", read.id));
  }
  data_beats_++;
  if (!last) return;

  Entry& entry = entries_[read.id];
  if (read.meta) {
    entry.meta_done = true;
    return;
  }
  entry.tile = kTileDone;
  entry.finished = now();
  last_beat_[read.id] = now();
  done_count_++;
  if (inval_reads_.erase(read.id) && inval_reads_.empty()) inval_settled_ = std::max(inval_settled_, now());
  if (inval_optional_.erase(read.id)) inval_settled_ = std::max(inval_settled_, now());
}

void Env::walk_beat(MemoryRead& read) {
  Vdut* dut = bench_.dut();
  if (dut->m_beat_valid) fail(text("walk beat of ID %d reached m_beat", read.id));
  Entry& entry = entries_[read.id];
  entry.walk_reads--;
  walk_reads_[read.log].returned = now();
  Walk& walk = walks_[read.walk];
  walk.reads_out--;
  int ctx = walk.ctx;
  int current = static_cast<int>(tables_[ctx].size()) - 1;
  bool ambiguous = walk.ambiguous;
  if (walk.epoch != current) {
    ambiguous = ambiguous_beat(ctx, walk.epoch);
    if (!ambiguous) {
      trace(text("walk beat ID %d walk %d discarded", read.id, read.walk));
      walk.finished = true;
      discarded_beats_++;
      inval_settled_ = std::max(inval_settled_, now());
      return;
    }
  }

  uint64_t word = read.words[(read.entry_address >> 3) & 3];
  trace(text("walk beat ID %d walk %d level %d word %016" PRIx64 " error %d%s", read.id, read.walk, read.level, word,
             read.error_beat == 0, ambiguous ? " ambiguous" : ""));
  int kind = -1;
  if (read.error_beat == 0) {
    kind = 2;
  } else if (read.level == 1) {
    if (word & 1) {
      walk.waiting_level2 = true;
      walk.level2_address = ((word & kTableMask) + 8ull * (walk.page & 0xfff)) & kAddressMask;
      level1_loaded_[ctx].insert(walk.page >> 12);
    } else {
      kind = 0;
    }
  } else if (word & 1) {
    walk.finished = true;
    mapped_seen_[ctx].insert(walk.page);
  } else {
    kind = 1;
  }
  if (kind < 0) return;

  walk.finished = true;
  trace(text("walk %d of ctx %d page %06x faulted, kind %d%s", read.walk, ctx, walk.page, kind,
             ambiguous ? ", may be discarded" : ""));
  FaultRecord record;
  record.ctx = ctx;
  record.page = walk.page;
  record.kind = kind;
  record.clock = now();
  record.active_until = now();
  record.ambiguous = ambiguous;
  records_.push_back(record);
  if (ambiguous || mapped_seen_[ctx].count(walk.page)) return;

  // Entries taken after the walk's first read looked up while it was in flight, so they surely
  // joined it. Earlier ones may have waited for a slot instead and walk again.
  uint64_t begin = epoch_start_[ctx].back();
  for (Entry& other : entries_) {
    if (!other.live || other.tile != kParked || other.ctx != ctx || page_number(other.va) != walk.page) continue;
    if ((current == 0 || other.taken > begin) && other.taken >= walk.started && other.taken + 2 <= now()) {
      other.must_fail = true;
    }
  }
}

// fault and invalidation outputs

void Env::fault() {
  Vdut* dut = bench_.dut();
  if (!dut->m_fault_valid) return;
  int id = dut->m_fault_id;
  Entry& entry = entries_[id];
  if (!entry.live || entry.tile != kParked) {
    fail(text("m_fault for ID %d, which has no tile read waiting in the unit", id));
    return;
  }
  uint32_t page = page_number(entry.va);
  trace(text("m_fault ID %d page %06x", id, page));
  FaultRecord* cause = nullptr;
  for (auto record = records_.rbegin(); record != records_.rend(); ++record) {
    if (record->ctx == entry.ctx && record->page == page && entry.taken <= record->active_until + 2) {
      cause = &*record;
      break;
    }
  }
  if (!cause) {
    fail(text("m_fault for ID %d (context %d, page %06x) with no faulting walk of its page that it could have waited "
              "on",
              id, entry.ctx, page));
  } else {
    cause->active_until = std::max(cause->active_until, now());
  }
  entry.tile = kFailed;
  entry.must_fail = false;
  entry.finished = now();
  failed_count_++;
  done_count_++;
}

void Env::fault_report() {
  Vdut* dut = bench_.dut();
  if (dut->walk_valid) walk_pulses_[dut->walk_ctx]++;
  if (!dut->fault_valid) return;
  int ctx = dut->fault_ctx;
  uint32_t page = dut->fault_page;
  int kind = dut->fault_kind;
  fault_reports_.push_back(FaultReport{now(), ctx, page, kind});
  trace(text("fault report ctx %d page %06x kind %d", ctx, page, kind));
  // the newest fault of the page, as a walk that may have been discarded need not report
  for (auto record = records_.rbegin(); record != records_.rend(); ++record) {
    if (!record->reported && record->ctx == ctx && record->page == page && record->kind == kind &&
        record->clock <= now()) {
      record->reported = true;
      if (kind < 3) fault_count_[kind]++;
      return;
    }
  }
  fail(text("fault report (context %d, page %06x, kind %d) matches no faulting walk", ctx, page, kind));
}

void Env::inval_done() {
  Vdut* dut = bench_.dut();
  if (dut->inval_done) {
    trace("inval_done");
    if (!inval_pending_) {
      fail("inval_done with no invalidation outstanding");
    } else if (!inval_reads_.empty()) {
      fail(text("inval_done while %zu tile reads translated before the pulse of clock %" PRIu64
                " wait for their last beat (ID %d)",
                inval_reads_.size(), inval_clock_, *inval_reads_.begin()));
    }
    inval_pending_ = false;
    inval_optional_.clear();
    inval_done_clock_ = now();
    longest_inval_ = std::max(longest_inval_, now() - inval_clock_);
    return;
  }
  if (!inval_pending_ || !inval_reads_.empty() || !inval_optional_.empty()) return;
  for (const Walk& walk : walks_) {
    if (walk.reads_out > 0 && ((inval_mask_ >> walk.ctx) & 1) &&
        walk.epoch + 1 < static_cast<int>(tables_[walk.ctx].size())) {
      return;
    }
  }
  if (now() > inval_settled_ + kDoneSlack) {
    fail(text("no inval_done %" PRIu64 " clocks after the pulse of clock %" PRIu64
              ", whose reads had their last beat by clock %" PRIu64,
              now() - inval_clock_, inval_clock_, inval_settled_));
    inval_pending_ = false;
  }
}

void Env::check_hold() {
  uint64_t hold = bench_.dut()->id_hold;
  for (int id = 0; id < kIds; id++) {
    if (entries_[id].walk_reads > 0 && !((hold >> id) & 1)) {
      fail(text("id_hold[%d] low while a walk read under ID %d has not returned", id, id));
    }
  }
  if (hold != id_hold_seen_) trace(text("id_hold %016" PRIx64, hold));
  id_hold_seen_ = hold;
}

// memory port and memory

void Env::memory_side() {
  if (beat_valid_) {
    MemoryRead& read = bus_[beat_id_].front();
    read.next_beat++;
    if (read.next_beat > read.length) bus_[beat_id_].pop_front();
    beat_valid_ = false;
  }

  if (bench_.chance(knobs.issue_rate)) {
    for (int offset = 0; offset < kContexts; offset++) {
      int ctx = (issue_pointer_ + offset) % kContexts;
      if (port_queue_[ctx].empty() || (((knobs.blocked | knobs.held) >> ctx) & 1)) continue;
      MemoryRead read = port_queue_[ctx].front();
      port_queue_[ctx].pop_front();
      if (read.walk >= 0) {
        for (int word = 0; word < 4; word++) read.words[word] = memory_.word(read.address + 8ull * word);
      }
      int latency = latency_of ? latency_of(read) : -1;
      if (latency < 0) {
        latency = knobs.latency_low +
                  static_cast<int>(bench_.below(static_cast<uint32_t>(knobs.latency_high - knobs.latency_low + 1)));
      }
      read.due = now() + static_cast<uint64_t>(latency);
      bool error = error_of ? error_of(read) : bench_.chance(read.walk >= 0 ? knobs.walk_error_rate : knobs.data_error_rate);
      if (error) read.error_beat = static_cast<int>(bench_.below(static_cast<uint32_t>(read.length + 1)));
      bus_[read.id].push_back(read);
      issue_pointer_ = (ctx + 1) % kContexts;
      break;
    }
  }

  uint8_t ready = 0;
  for (int ctx = 0; ctx < kContexts; ctx++) {
    bool room = static_cast<int>(port_queue_[ctx].size()) < knobs.queue_depth[ctx];
    if (room && !((knobs.blocked >> ctx) & 1) && bench_.chance(knobs.ready_rate[ctx])) ready |= 1u << ctx;
  }
  ready_ = ready;
}

void Env::free_entries() {
  for (int id = 0; id < kIds; id++) {
    Entry& entry = entries_[id];
    if (!entry.live) continue;
    bool meta_done = !entry.has_meta || entry.meta_done;
    bool tile_done = !entry.has_tile || entry.tile == kTileDone || entry.tile == kFailed;
    if (meta_done && tile_done && entry.walk_reads == 0 && !((id_hold_seen_ >> id) & 1)) {
      retired_[id] = entry;
      retired_[id].live = false;
      entry = Entry();
    }
  }
}

// one clock

bool Env::step() {
  Vdut* dut = bench_.dut();
  release_tiles();

  dut->inval_valid = 0;
  dut->inval_mask = 0;
  if (!pulse_requested_ && !inval_pending_ && knobs.inval_rate > 0 && bench_.chance(knobs.inval_rate)) {
    uint8_t mask = 0;
    while (!mask) mask = static_cast<uint8_t>(bench_.below(256)) & knobs.active;
    static const Rewrite kRewrites[] = {kKeep, kInPlace, kNewLevel2, kFresh, kInPlace};
    invalidate(mask, kRewrites[bench_.below(5)], bench_.chance(knobs.enable_toggle_rate));
  }
  if (pulse_requested_ && !inval_pending_) apply_pulse();
  drive_config();
  dut->m_rd_ready = ready_;
  choose_beat();

  dut->s_rd_valid = 0;
  dut->s_rd_meta = 0;
  bench_.settle();
  uint8_t ready = dut->s_rd_ready;
  s_rd_ready_seen_ = ready;
  presented_id_ = -1;
  if (bench_.chance(knobs.present_rate)) {
    int start = static_cast<int>(bench_.below(kContexts));
    for (int offset = 0; offset < kContexts; offset++) {
      int ctx = (start + offset) % kContexts;
      if (mshr_queue_[ctx].empty() || !((ready >> ctx) & 1)) continue;
      int id = mshr_queue_[ctx].front();
      mshr_queue_[ctx].pop_front();
      const Entry& entry = entries_[id];
      presented_id_ = id;
      presented_meta_ = entry.has_meta && !entry.meta_presented;
      dut->s_rd_valid = 1;
      dut->s_rd_id = static_cast<uint8_t>(id);
      dut->s_rd_ctx = static_cast<uint8_t>(ctx);
      dut->s_rd_meta = presented_meta_;
      dut->s_rd_addr = presented_meta_ ? entry.meta_address : entry.va;
      dut->s_rd_len = static_cast<uint8_t>(presented_meta_ ? 0 : entry.length);
      break;
    }
  }
  bench_.settle();
  if (dut->s_rd_ready != ready) fail("s_rd_ready changed with s_rd_valid in the same clock");

  pass_through_ = false;
  if (presented_id_ >= 0) {
    const Entry& entry = entries_[presented_id_];
    take_read(presented_id_, entry.ctx, presented_meta_ ? entry.meta_address : entry.va,
              presented_meta_ ? 0 : entry.length, presented_meta_);
  }
  own_read();
  if (ready & ~ready_) fail(text("s_rd_ready %02x high for a context whose m_rd_ready (%02x) is low", ready, ready_));
  beat();
  fault();
  fault_report();
  inval_done();
  check_hold();

  if (!bench_.tick()) fail("assertion failed");
  memory_side();
  free_entries();
  generate();
  return ok();
}

bool Env::run(uint64_t clocks) {
  for (uint64_t clock = 0; clock < clocks; clock++) {
    if (!step()) return false;
  }
  return true;
}

bool Env::quiet() const {
  for (const Entry& entry : entries_) {
    if (entry.live) return false;
  }
  for (int ctx = 0; ctx < kContexts; ctx++) {
    if (!mshr_queue_[ctx].empty() || !port_queue_[ctx].empty()) return false;
  }
  for (const auto& queue : bus_) {
    if (!queue.empty()) return false;
  }
  return !inval_pending_ && !pulse_requested_;
}

bool Env::wait_until(const std::function<bool()>& done, uint64_t limit) {
  for (uint64_t clock = 0; clock < limit; clock++) {
    if (done()) return true;
    if (!step()) return false;
  }
  return done();
}

bool Env::drain(uint64_t limit) {
  double generate_rate = knobs.generate_rate;
  double inval_rate = knobs.inval_rate;
  knobs.generate_rate = 0;
  knobs.inval_rate = 0;
  bool drained = wait_until([this] { return quiet(); }, limit);

  // fault reports and id_hold may trail the last read by a few clocks
  if (drained) run(16);
  knobs.generate_rate = generate_rate;
  knobs.inval_rate = inval_rate;
  if (!ok()) return false;
  if (!drained) {
    int waiting = 0;
    int first = -1;
    for (int id = 0; id < kIds; id++) {
      if (entries_[id].live) {
        waiting++;
        if (first < 0) first = id;
      }
    }
    fail(text("not drained after %" PRIu64 " clocks: %d entries live (first ID %d, tile state %d), invalidation %s",
              limit, waiting, first, first >= 0 ? entries_[first].tile : -1, inval_pending_ ? "pending" : "done"));
    return false;
  }
  final_checks();
  return ok();
}

void Env::final_checks() {
  for (const FaultRecord& record : records_) {
    if (!record.ambiguous && !record.reported) {
      fail(text("walk of context %d page %06x faulted (kind %d) at clock %" PRIu64 " and was never reported",
                record.ctx, record.page, record.kind, record.clock));
      break;
    }
  }
  if (id_hold_seen_) fail(text("id_hold %016" PRIx64 " still set with nothing outstanding", id_hold_seen_));
  for (int ctx = 0; ctx < kContexts; ctx++) {
    bool wrong = exact_walks_ ? walk_pulses_[ctx] != walks_seen_[ctx] : walk_pulses_[ctx] < walks_seen_[ctx];
    if (wrong) {
      fail(text("context %d: %d walk_valid pulses for %d walks seen on m_rd", ctx, walk_pulses_[ctx], walks_seen_[ctx]));
    }
  }
}

void Env::print_counts() const {
  std::printf("  %s: %" PRIu64 " clocks, %" PRIu64 " reads taken, %" PRIu64 " passed through, %" PRIu64
              " translated (%" PRIu64 " left one clock after their lookup), %" PRIu64 " data beats\n",
              name_.c_str(), bench_.cycle(), taken_count_, pass_count_, translated_count_, hit_count_, data_beats_);
  int walks = 0;
  int pulses = 0;
  for (int ctx = 0; ctx < kContexts; ctx++) {
    walks += walks_seen_[ctx];
    pulses += walk_pulses_[ctx];
  }
  std::printf("  %d walks seen, %d walk_valid, %zu walk reads, faults by kind %" PRIu64 "/%" PRIu64 "/%" PRIu64
              ", %" PRIu64 " entries failed, %" PRIu64 " invalidations (longest %" PRIu64
              " clocks), %" PRIu64 " discarded walk beats\n",
              walks, pulses, walk_reads_.size(), fault_count_[0], fault_count_[1], fault_count_[2], failed_count_,
              pulse_count_, longest_inval_, discarded_beats_);
}

}  // namespace xlate
