#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "address_space.h"
#include "tile_loop.h"
#include "top_env.h"
#include "top_tests.h"

namespace top {

namespace {

constexpr uint32_t kFaultValid = 0x80000000u;
constexpr uint32_t kErrXlateBit = 1u << kErrXlate;

uint32_t fault_word(int context, uint64_t address, int kind) {
  return kFaultValid | uint32_t(kind) << 28 | uint32_t(context) << 24 | uint32_t((address >> 16) & 0xFFFFFF);
}

std::string fault_text(uint32_t value) {
  if (!(value & kFaultValid)) return hex(value) + " (no fault recorded)";
  char text[96];
  std::snprintf(text, sizeof text, "%s (context %u, page 0x%06x, kind %u)", hex(value).c_str(), (value >> 24) & 7,
                value & 0xFFFFFF, (value >> 28) & 3);
  return text;
}

// Reads at the memory ports while it lives: walk reads and translated tile reads by context,
// every read still outstanding, and a hook for the test.
class ReadWatch {
 public:
  explicit ReadWatch(TopEnv& env) : env_(env) {
    for (int p = 0; p < kSlices; p++) {
      AxiMemory& model = *env_.memories[p];
      saved_issue_.push_back(model.on_issue);
      saved_beat_.push_back(model.on_beat);
      auto previous_issue = model.on_issue;
      auto previous_beat = model.on_beat;
      model.on_issue = [this, p, previous_issue](const AxiReadRecord& read) {
        if (previous_issue) previous_issue(read);
        issue(p, read);
      };
      model.on_beat = [this, p, previous_beat](const AxiReadRecord& read, uint32_t beat) {
        if (previous_beat) previous_beat(read, beat);
        if (beat + 1 != read.beats) return;
        outstanding_[p].erase(read.serial);
        if (on_last_beat) on_last_beat(p, read);
      };
    }
  }

  ~ReadWatch() {
    for (int p = 0; p < kSlices; p++) {
      env_.memories[p]->on_issue = saved_issue_[p];
      env_.memories[p]->on_beat = saved_beat_[p];
    }
  }

  std::function<void(int port, const AxiReadRecord&)> on_issue;
  std::function<void(int port, const AxiReadRecord&)> on_last_beat;
  uint64_t walk_reads[kNumContexts] = {};
  uint64_t tile_reads[kNumContexts] = {};
  // slices and virtual pages of translated tile reads, by context
  std::set<std::pair<int, uint64_t>> pages[kNumContexts];

  void reset() { for (auto& reads : outstanding_) reads.clear(); }

  int outstanding_walks() const {
    int count = 0;
    for (const auto& reads : outstanding_) {
      for (const auto& entry : reads) count += entry.second.second;
    }
    return count;
  }

  // the first outstanding read that touches [first, first + bytes), or null
  const AxiReadRecord* outstanding_in(uint64_t first, uint64_t bytes) const {
    for (const auto& reads : outstanding_) {
      for (const auto& entry : reads) {
        if (entry.second.first.overlaps(first, bytes)) return &entry.second.first;
      }
    }
    return nullptr;
  }

 private:
  void issue(int p, const AxiReadRecord& read) {
    TopEnv::RegionKind kind;
    int context = -1;
    uint64_t virtual_address = 0;
    bool walk = false;
    if (env_.describe(read.addr, &kind, &context, &virtual_address)) {
      walk = kind == TopEnv::kPageTable;
      if (walk) walk_reads[context]++;
      if ((kind == TopEnv::kRawData || kind == TopEnv::kCodedData) && virtual_address != read.addr) {
        tile_reads[context]++;
        pages[context].insert({p, virtual_address & kXlatePageMask});
      }
    }
    outstanding_[p][read.serial] = {read, walk};
    if (on_issue) on_issue(p, read);
  }

  TopEnv& env_;
  std::vector<std::function<void(const AxiReadRecord&)>> saved_issue_;
  std::vector<std::function<void(const AxiReadRecord&, uint32_t)>> saved_beat_;
  std::map<uint64_t, std::pair<AxiReadRecord, bool>> outstanding_[kSlices];
};

struct XlateCounters {
  uint64_t walks[kNumContexts] = {};
  uint64_t faults[kNumContexts] = {};
  uint64_t fill_bytes[kNumContexts] = {};
  uint64_t fill_beats[kNumContexts] = {};
  uint64_t walk_reads[kNumContexts] = {};
  uint64_t tile_reads[kNumContexts] = {};
};

bool read_counters(TopEnv& env, const ReadWatch& watch, XlateCounters* out) {
  for (int c = 0; c < kNumContexts; c++) {
    if (!env.read_stat(c, kXlateWalks, &out->walks[c]) || !env.read_stat(c, kXlateFaults, &out->faults[c]) ||
        !env.read_stat(c, kFillBytes, &out->fill_bytes[c])) {
      return false;
    }
    out->fill_beats[c] = env.counts.fill_beats[c];
    out->walk_reads[c] = watch.walk_reads[c];
    out->tile_reads[c] = watch.tile_reads[c];
  }
  return true;
}

// A walk issues at most two reads, a fault ends a walk, and every beat from memory, walk beats
// included, counts 32 fill bytes. Contexts not in translated never walk. A walk discarded by an
// invalidation before its first read counts without a read, so only runs that invalidate no
// context under traffic can expect a read for every walk.
bool check_counters(const XlateCounters& before, const XlateCounters& after, uint32_t translated,
                    uint32_t faulting, std::string* why, bool invalidated = false) {
  for (int c = 0; c < kNumContexts; c++) {
    uint64_t walks = after.walks[c] - before.walks[c];
    uint64_t faults = after.faults[c] - before.faults[c];
    uint64_t reads = after.walk_reads[c] - before.walk_reads[c];
    uint64_t beats = after.fill_beats[c] - before.fill_beats[c];
    uint64_t bytes = after.fill_bytes[c] - before.fill_bytes[c];
    std::string label = "context " + std::to_string(c) + ": ";
    if (walks || reads || faults) {
      std::printf("%s%llu walks, %llu walk reads, %llu faults, %llu tile reads translated\n", label.c_str(),
                  static_cast<unsigned long long>(walks), static_cast<unsigned long long>(reads),
                  static_cast<unsigned long long>(faults),
                  static_cast<unsigned long long>(after.tile_reads[c] - before.tile_reads[c]));
    }
    expect(bytes == 32 * beats,
           label + "FILL_BYTES grew by " + std::to_string(bytes) + ", memory returned " + std::to_string(beats) + " beats",
           why);
    expect((invalidated || walks <= reads) && reads <= 2 * walks,
           label + std::to_string(walks) + " walks counted against " + std::to_string(reads) + " walk reads", why);
    expect(faults <= walks, label + std::to_string(faults) + " faults counted against " + std::to_string(walks) + " walks",
           why);
    if (!((translated >> c) & 1)) expect(walks == 0 && reads == 0, label + "walks without translation", why);
    if (!((faulting >> c) & 1)) expect(faults == 0, label + std::to_string(faults) + " faults without a cause", why);
  }
  return why->empty();
}

uint32_t read_fault(TopEnv& env) {
  uint32_t value = 0;
  env.read_reg(reg::kXlateFault, &value);
  return value;
}

// a surface of 32-bit texels whose tiles take every kind of code
Surface coded_surface(TopEnv& env, uint32_t slot, uint32_t width, uint32_t height, uint32_t context) {
  Surface surface = compressed_surface(env, slot, width, height, context);
  for (uint32_t ty = 0; ty < (height + 7) / 8; ty++) {
    for (uint32_t tx = 0; tx < (width * 4 + 31) / 32; tx++) write_tile(env, surface, tx, ty, int(env.below(6)));
  }
  return surface;
}

// one lane on each sector of a tile
Quad tile_quad(const Surface& surface, uint32_t tile_x, uint32_t tile_y) {
  Quad quad;
  quad.slot = surface.slot;
  quad.lane_valid = 0xF;
  uint32_t texels = 16 >> surface.descriptor.texel;
  for (int lane = 0; lane < kLanes; lane++) {
    quad.x[lane] = static_cast<uint16_t>(tile_x * 2 * texels + (lane & 1) * texels + (lane >> 1) % texels);
    quad.y[lane] = static_cast<uint16_t>(tile_y * 8 + (lane >> 1) * 4 + 1);
  }
  return quad;
}

// the tiles of a surface whose virtual address lies in [first, first + bytes)
std::vector<std::pair<uint32_t, uint32_t>> tiles_in(const Surface& surface, uint64_t first, uint64_t bytes) {
  std::vector<std::pair<uint32_t, uint32_t>> tiles;
  uint32_t across = ((surface.width << surface.descriptor.texel) + 31) / 32;
  for (uint32_t ty = 0; ty < (surface.height + 7) / 8; ty++) {
    for (uint32_t tx = 0; tx < across; tx++) {
      uint64_t tile = surface.descriptor.base + tile_offset(surface.descriptor, tx, ty);
      if (tile >= first && tile < first + bytes) tiles.push_back({tx, ty});
    }
  }
  return tiles;
}

uint64_t tile_address(const Surface& surface, uint32_t tile_x, uint32_t tile_y) {
  return surface.descriptor.base + tile_offset(surface.descriptor, tile_x, tile_y);
}

// lanes with an error and lanes in all, of the answers tagged with a given tag
struct LaneTally {
  uint64_t errors = 0;
  uint64_t lanes = 0;
};

// the bound itself is judged by the environment at every B
bool report_drain_bound(const TopEnv& env, std::string* why) {
  if (!expect(env.drain_writes > 0, "no invalidating write was judged against the drain bound", why)) return false;
  std::printf("%llu invalidating writes, T later than E + 2 for %llu, B - max(E + 2, T) at most %lld clocks against "
              "a bound of %llu\n",
              static_cast<unsigned long long>(env.drain_writes), static_cast<unsigned long long>(env.drain_waited),
              static_cast<long long>(env.drain_delay_max), static_cast<unsigned long long>(kXlateDrainExtra));
  return true;
}

void tally_answers(TopEnv& env, std::map<int, LaneTally>* tally) {
  env.on_answer = [tally](int, const Pending& pending, const QuadResponse& response, uint64_t) {
    LaneTally& entry = (*tally)[pending.tag];
    for (int lane = 0; lane < kLanes; lane++) {
      if (!((response.lane_valid >> lane) & 1)) continue;
      entry.lanes++;
      entry.errors += (response.lane_error >> lane) & 1;
    }
  };
}

}  // namespace

// contexts with translation on and off side by side, with surfaces that cross pages

bool test_xlate_mixed(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start(6, true)) return settle(env, why);
  env.drain_bound = true;
  int profile = set_random_profile(env, options.seed);
  ReadWatch watch(env);
  XlateCounters before;
  if (!read_counters(env, watch, &before)) return settle(env, why);

  // contexts 1, 3 and 5 translate, the others read physical addresses
  const uint32_t translated = 0x2A;
  std::map<int, AddressSpace> spaces;
  for (int c : {1, 3, 5}) spaces.emplace(c, AddressSpace(env, c));

  std::vector<Surface> surfaces;
  std::set<uint32_t> slots;
  for (int index = 0; index < 8; index++) {
    uint32_t slot;
    do {
      slot = 2 + env.below(kNumSlots - 2);
    } while (slots.count(slot) || slot == 1 + 37);
    slots.insert(slot);
    uint32_t context = index % kNumContexts;
    bool large = index < 3 || profile == 2;
    uint32_t width = large ? 512 + env.below(512) : 32 + env.below(160);
    uint32_t height = large ? 128 + env.below(256) : 16 + env.below(96);
    Surface surface = index % 3 == 1 ? coded_surface(env, slot, width, height, context)
                                     : env.make_surface(slot, index % 3 == 0 ? 2 : env.below(4), width, height, context);
    if (spaces.count(int(context))) spaces.at(int(context)).adopt(&surface, index % 2 == 1);
    surfaces.push_back(surface);
  }
  // a surface of context 3 under the same virtual addresses as one of context 1
  Surface alias = env.make_surface(1000, 2, 256, 64, 3);
  spaces.at(3).adopt(&alias, true, surfaces[1].descriptor.base);
  surfaces.push_back(alias);

  // a translated surface is swapped under traffic with a copy in the same space
  const int swap = 3;
  Surface twin = env.copy_layout(surfaces[swap]);
  spaces.at(3).adopt(&twin, true);

  // the tables are complete before translation is turned on
  for (auto& entry : spaces) {
    if (!configure(env, entry.second.enable_writes())) return settle(env, why);
  }
  for (const Surface& surface : surfaces) {
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
  }

  uint32_t per_port = static_cast<uint32_t>(std::min<uint64_t>(options.quads, 1200));
  for (int k = 0; k < kPorts; k++) {
    for (uint32_t i = 0; i < per_port; i++) env.issue(k, random_quad(env, surfaces));
  }

  // invalidations of random contexts under traffic, beside the swaps and settings
  bool swapped = false;
  Descriptor current = surfaces[swap].descriptor;
  uint64_t invalidations = 0;
  while (env.ok()) {
    bool busy = false;
    for (const auto& client : env.port) busy |= client.busy();
    if (!busy) break;
    if (env.axil.idle() && env.chance(0.01)) {
      uint32_t pick = env.below(10);
      if (pick < 3) {
        swapped = !swapped;
        current.base = swapped ? twin.descriptor.base : surfaces[swap].descriptor.base;
        current.version = (current.version + 1) & 0xFF;
        env.queue_commit(surfaces[swap].slot, current);
      } else if (pick < 6) {
        env.queue_write(reg::kXlateInval, env.random_word() & 0xFF);
        invalidations++;
      } else {
        queue_random_config(env);
      }
    }
    env.step();
  }
  if (!env.drain()) return settle(env, why);
  std::printf("%llu quads, %llu invalidations under traffic\n", static_cast<unsigned long long>(env.total_answered()),
              static_cast<unsigned long long>(invalidations));
  report_drain_bound(env, why);

  XlateCounters after;
  if (!read_counters(env, watch, &after)) return settle(env, why);
  check_counters(before, after, translated, 0, why, true);
  for (int c : {1, 3, 5}) {
    expect(after.walks[c] > before.walks[c], "context " + std::to_string(c) + " translated without a walk", why);
  }
  uint32_t errors = read_errors(env);
  uint32_t allowed = (1u << kErrSlotDisabled) | (1u << kErrConfig);
  expect((errors & ~allowed) == 0, "ERR_STATUS " + hex(errors) + " without a fault or read error injected", why);
  uint32_t fault = read_fault(env);
  expect(fault == 0, "XLATE_FAULT " + fault_text(fault) + " without a fault", why);
  return settle(env, why) && why->empty();
}

// raster streams over surfaces of several pages each, scattered and in order

bool test_xlate_pages(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.9, 0.6);
  ReadWatch watch(env);
  const int context = 2;
  AddressSpace space(env, context);

  // A pitch of 1.5 or 2 KiB puts page boundaries inside tile rows, so quads straddle them.
  Surface narrow = env.make_surface(700, 2, 48, 1600, context);
  Surface wide = env.make_surface(701, 1, 512, 512, context);
  space.adopt(&narrow, true);
  space.adopt(&wide, false);
  std::printf("%zu and %zu pages\n", space.pages(narrow).size(), space.pages(wide).size());
  if (!configure(env, space.enable_writes())) return settle(env, why);
  for (const Surface* surface : {&narrow, &wide}) {
    if (!env.commit(surface->slot, surface->descriptor, true)) return settle(env, why);
  }

  for (int pass = 0; pass < 2 && env.ok(); pass++) {
    // new versions, so that every tile is read from memory again
    if (pass > 0) {
      for (Surface* surface : {&narrow, &wide}) {
        surface->descriptor.version = (surface->descriptor.version + 1) & 0xFF;
        if (!env.commit(surface->slot, surface->descriptor)) return settle(env, why);
      }
    }
    XlateCounters before;
    if (!read_counters(env, watch, &before)) return settle(env, why);
    watch.pages[context].clear();
    int next = 0;
    for (const Surface* surface : {&narrow, &wide}) {
      for (uint32_t v = pass; v + 1 < surface->height; v += 4) {
        for (uint32_t u = 3 * pass; u + 1 < surface->width; u += 8) env.issue(next++ % kPorts, env.bilinear(*surface, u, v));
      }
    }
    if (!env.drain()) return settle(env, why);
    XlateCounters after;
    if (!read_counters(env, watch, &after)) return settle(env, why);
    check_counters(before, after, 1u << context, 0, why);

    // Each slice starts without translations, and its 8 entries per context cannot hold the
    // pages of a longer raster, so the second pass walks again.
    uint64_t walks = after.walks[context] - before.walks[context];
    uint64_t tile_reads = after.tile_reads[context] - before.tile_reads[context];
    uint64_t pairs = watch.pages[context].size();
    uint64_t resident = pass == 0 ? 0 : 8 * kSlices;
    std::printf("pass %d: %llu walks for %llu translated tile reads on %llu slice and page pairs\n", pass,
                static_cast<unsigned long long>(walks), static_cast<unsigned long long>(tile_reads),
                static_cast<unsigned long long>(pairs));
    expect(walks + resident >= pairs,
           "pass " + std::to_string(pass) + ": " + std::to_string(walks) + " walks for pages read on " +
               std::to_string(pairs) + " slice and page pairs",
           why);
    expect(walks <= tile_reads, "more walks than tile reads, with no fault and no invalidation", why);
  }
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors), why);
  return settle(env, why) && why->empty();
}

// invalid entries at both levels, the fault record, the interrupt and the counters

bool test_xlate_faults(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.9, 0.7);
  ReadWatch watch(env);
  const int context = 2;
  AddressSpace space(env, context);
  std::map<int, LaneTally> tally;
  tally_answers(env, &tally);

  // four pages; the second loses its level-2 entry
  Surface surface = env.make_surface(600, 2, 256, 256, context);
  space.adopt(&surface, true);
  std::vector<uint64_t> pages = space.pages(surface);
  if (!expect(pages.size() >= 4, "the surface spans fewer than four pages", why)) return false;
  uint64_t hole = pages[1];
  uint64_t hole_physical = space.physical(hole);
  space.unmap(hole);

  // a second surface in the next 256 MiB, whose level-1 entry is invalid
  Surface far = env.make_surface(601, 2, 64, 64, context);
  uint64_t far_base = ((surface.descriptor.base >> 28) + 1) << 28;
  space.adopt(&far, false, far_base | (far.descriptor.base & (kXlatePageBytes - 1)));
  space.unmap_table(far.descriptor.base);

  if (!configure(env, space.enable_writes())) return settle(env, why);
  for (const Surface* item : {&surface, &far}) {
    if (!env.commit(item->slot, item->descriptor, true)) return settle(env, why);
  }
  XlateCounters start;
  if (!read_counters(env, watch, &start)) return settle(env, why);

  auto issue_tiles = [&](const Surface& item, uint64_t first, uint64_t bytes, int tag, size_t limit) {
    auto tiles = tiles_in(item, first, bytes);
    std::set<uint32_t> slices;
    for (size_t i = 0; i < tiles.size() && i < limit; i++) {
      env.issue(int(i % kPorts), tile_quad(item, tiles[i].first, tiles[i].second), tag);
      slices.insert(slice_of(tile_address(item, tiles[i].first, tiles[i].second)));
    }
    return slices.size();
  };

  // a level-2 fault
  size_t slices = issue_tiles(surface, hole, kXlatePageBytes, 1, 64);
  if (!env.drain()) return settle(env, why);
  XlateCounters first;
  if (!read_counters(env, watch, &first)) return settle(env, why);
  expect(tally[1].lanes > 0 && tally[1].errors == tally[1].lanes,
         std::to_string(tally[1].errors) + " of " + std::to_string(tally[1].lanes) + " lanes on an unmapped page failed",
         why);
  expect(first.faults[context] - start.faults[context] >= slices,
         std::to_string(first.faults[context] - start.faults[context]) + " faults counted for an unmapped page read in " +
             std::to_string(slices) + " slices",
         why);
  uint32_t errors = read_errors(env);
  expect(errors == kErrXlateBit, "ERR_STATUS " + hex(errors) + " after a level-2 fault, expected XLATE alone", why);
  uint32_t fault = read_fault(env);
  uint32_t expected = fault_word(context, hole, kFaultLevel2);
  expect(fault == expected, "XLATE_FAULT " + fault_text(fault) + ", expected " + fault_text(expected), why);
  env.idle_clocks(10);
  expect(!env.dut()->irq, "irq high with ERR_IRQ_EN clear", why);
  env.write_reg(reg::kErrIrqEn, kErrXlateBit);
  env.idle_clocks(10);
  expect(env.dut()->irq, "irq low with ERR_STATUS.XLATE and its enable set", why);

  // a level-1 fault leaves the first record while the bit stays set
  issue_tiles(far, far.descriptor.base, far.data_bytes(), 2, 16);
  if (!env.drain()) return settle(env, why);
  expect(tally[2].lanes > 0 && tally[2].errors == tally[2].lanes, "lanes under an invalid level-1 entry answered", why);
  fault = read_fault(env);
  expect(fault == expected, "XLATE_FAULT " + fault_text(fault) + " after a second fault, expected the first, " +
                                fault_text(expected),
         why);

  // clearing the bit clears the record, and the next fault is captured
  env.write_reg(reg::kErrStatus, kErrXlateBit);
  env.idle_clocks(10);
  fault = read_fault(env);
  expect(!(fault & kFaultValid), "XLATE_FAULT " + fault_text(fault) + " still valid after ERR_STATUS.XLATE was cleared",
         why);
  expect(!env.dut()->irq, "irq high after ERR_STATUS.XLATE was cleared", why);
  issue_tiles(far, far.descriptor.base, far.data_bytes(), 3, 16);
  if (!env.drain()) return settle(env, why);
  fault = read_fault(env);
  expected = fault_word(context, far.descriptor.base, kFaultLevel1);
  expect(fault == expected, "XLATE_FAULT " + fault_text(fault) + ", expected " + fault_text(expected), why);
  expect(tally[3].errors == tally[3].lanes, "lanes under an invalid level-1 entry answered", why);

  // faults are not cached: the same page walks and fails again
  XlateCounters again;
  if (!read_counters(env, watch, &again)) return settle(env, why);
  issue_tiles(surface, hole, kXlatePageBytes, 4, 8);
  if (!env.drain()) return settle(env, why);
  XlateCounters later;
  if (!read_counters(env, watch, &later)) return settle(env, why);
  expect(later.walks[context] > again.walks[context] && later.faults[context] > again.faults[context],
         "an unmapped page read again did not walk and fault again", why);
  expect(tally[4].errors == tally[4].lanes, "lanes on an unmapped page answered on the second try", why);

  // the whole surface, faulting and mapped pages mixed, from every port
  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 120; i++) env.issue(k, env.chance(0.5) ? env.scattered(surface) : env.bilinear(surface, env.below(256), env.below(256)), 5);
  }
  if (!env.drain()) return settle(env, why);

  // mapped again and invalidated, the same tiles return data
  space.map(hole, hole_physical);
  space.map_table(far.descriptor.base);
  if (!env.write_reg(reg::kXlateInval, 1u << context)) return settle(env, why);
  issue_tiles(surface, hole, kXlatePageBytes, 6, 64);
  issue_tiles(far, far.descriptor.base, far.data_bytes(), 6, 64);
  if (!env.drain()) return settle(env, why);
  expect(tally[6].lanes > 0 && tally[6].errors == 0, "lanes failed after their pages were mapped", why);

  XlateCounters end;
  if (!read_counters(env, watch, &end)) return settle(env, why);
  check_counters(start, end, 1u << context, 1u << context, why);
  errors = read_errors(env);
  expect(errors == kErrXlateBit, "ERR_STATUS " + hex(errors) + " after translation faults, expected XLATE alone", why);
  env.write_reg(reg::kErrStatus, 0x7F);
  env.on_answer = nullptr;
  return settle(env, why) && why->empty();
}

// SLVERR and DECERR on walk reads, at each level

bool test_xlate_walk_error(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.drain_bound = true;
  env.set_backpressure(0.9, 0.7);
  ReadWatch watch(env);
  const int context = 3;
  AddressSpace space(env, context);
  std::map<int, LaneTally> tally;
  tally_answers(env, &tally);

  Surface surface = env.make_surface(620, 2, 256, 256, context);
  space.adopt(&surface, true);
  std::vector<uint64_t> pages = space.pages(surface);
  Surface other = env.make_surface(621, 0, 256, 64, 4);
  if (!configure(env, space.enable_writes())) return settle(env, why);
  for (const Surface* item : {&surface, &other}) {
    if (!env.commit(item->slot, item->descriptor, true)) return settle(env, why);
  }
  XlateCounters start;
  if (!read_counters(env, watch, &start)) return settle(env, why);

  auto fail_walks = [&](uint64_t entry, uint32_t resp) {
    AxiErrorRule rule;
    rule.first = walk_beat(entry);
    rule.last = rule.first + kBeatBytes - 1;
    rule.resp = resp;
    rule.count = -1;
    for (auto& model : env.memories) model->add_error(rule);
  };
  auto issue_page = [&](uint64_t page, int tag) {
    auto tiles = tiles_in(surface, page, kXlatePageBytes);
    for (size_t i = 0; i < tiles.size() && i < 48; i++) {
      env.issue(int(i % kPorts), tile_quad(surface, tiles[i].first, tiles[i].second), tag);
    }
    // another context's traffic beside it, unaffected
    for (int i = 0; i < 16; i++) env.issue(i % kPorts, env.scattered(other), 0);
  };

  // every level-2 read of the first page fails
  fail_walks(level2_entry_address(env.tables.entry(level1_entry_address(space.root(), pages[0]), env.now()) & kTableBaseMask,
                                  pages[0]),
             kRespSlvErr);
  issue_page(pages[0], 1);
  if (!env.drain()) return settle(env, why);
  for (auto& model : env.memories) model->clear_errors();
  expect(tally[1].lanes > 0 && tally[1].errors == tally[1].lanes,
         std::to_string(tally[1].errors) + " of " + std::to_string(tally[1].lanes) +
             " lanes failed whose every level-2 walk read returned SLVERR",
         why);
  uint32_t errors = read_errors(env);
  expect(errors == kErrXlateBit, "ERR_STATUS " + hex(errors) + " after walk read errors, expected XLATE alone", why);
  uint32_t fault = read_fault(env);
  uint32_t expected = fault_word(context, pages[0], kFaultWalkRead);
  expect(fault == expected, "XLATE_FAULT " + fault_text(fault) + ", expected " + fault_text(expected), why);
  env.write_reg(reg::kErrStatus, kErrXlateBit);

  // every level-1 read fails, after an invalidation drops the cached level-1 entries
  if (!env.write_reg(reg::kXlateInval, 1u << context)) return settle(env, why);
  fail_walks(level1_entry_address(space.root(), pages[2]), kRespDecErr);
  issue_page(pages[2], 2);
  if (!env.drain()) return settle(env, why);
  for (auto& model : env.memories) model->clear_errors();
  expect(tally[2].lanes > 0 && tally[2].errors == tally[2].lanes,
         "lanes answered whose every level-1 walk read returned DECERR", why);
  fault = read_fault(env);
  expected = fault_word(context, pages[2], kFaultWalkRead);
  expect(fault == expected, "XLATE_FAULT " + fault_text(fault) + ", expected " + fault_text(expected), why);
  env.write_reg(reg::kErrStatus, kErrXlateBit);

  // one failing walk read among many, with the pages read again once it has failed
  if (!env.write_reg(reg::kXlateInval, 1u << context)) return settle(env, why);
  AxiErrorRule once;
  once.first = walk_beat(level1_entry_address(space.root(), pages[3]));
  once.last = once.first + kBeatBytes - 1;
  once.count = 1;
  for (auto& model : env.memories) model->add_error(once);
  issue_page(pages[3], 3);
  issue_page(pages[1], 3);
  if (!env.drain()) return settle(env, why);
  for (auto& model : env.memories) model->clear_errors();
  issue_page(pages[0], 4);
  issue_page(pages[2], 4);
  issue_page(pages[3], 4);
  if (!env.drain()) return settle(env, why);
  expect(tally[4].errors == 0, "lanes failed after the walk read errors ended", why);

  // random read errors on every kind of read under random traffic
  env.write_reg(reg::kErrStatus, 0x7F);
  for (auto& model : env.memories) model->config.error_rate = 0.04;
  std::vector<Surface> surfaces = {surface, other};
  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 200; i++) env.issue(k, random_quad(env, surfaces), 5);
  }
  env.idle_clocks(500);
  env.queue_write(reg::kXlateInval, 1u << context);
  if (!env.drain()) return settle(env, why);
  for (auto& model : env.memories) model->config.error_rate = 0;
  std::printf("random phase: %llu lanes failed of %llu\n", static_cast<unsigned long long>(tally[5].errors),
              static_cast<unsigned long long>(tally[5].lanes));
  errors = read_errors(env);
  uint32_t allowed = kErrXlateBit | (1u << kErrRead);
  expect((errors & ~allowed) == 0, "ERR_STATUS " + hex(errors) + " after random read errors", why);
  report_drain_bound(env, why);

  XlateCounters end;
  if (!read_counters(env, watch, &end)) return settle(env, why);
  check_counters(start, end, 1u << context, 1u << context, why, true);
  env.write_reg(reg::kErrStatus, 0x7F);
  env.on_answer = nullptr;
  return settle(env, why) && why->empty();
}

// Invalidations while walks and reads are in flight. Pages of a surface move to new physical
// pages with the same contents, then the context is invalidated. From the B response the old
// pages are overwritten, and no read may reach them: none is outstanding at B and none is
// issued after it.

bool test_xlate_invalidate(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.drain_bound = true;
  env.set_backpressure(0.85, 0.6);
  ReadWatch watch(env);
  const int context = 1;
  AddressSpace space(env, context);
  AddressSpace bystander(env, 6);

  Surface surface = env.make_surface(640, 2, 512, 256, context);
  space.adopt(&surface, true);
  Surface compressed = coded_surface(env, 641, 128, 128, context);
  space.adopt(&compressed, true);
  Surface beside = env.make_surface(642, 1, 256, 128, 6);
  bystander.adopt(&beside, true);
  Surface plain = env.make_surface(643, 0, 512, 64, 4);
  std::vector<Surface> moving = {surface, compressed};
  std::vector<Surface> all = {surface, compressed, beside, plain};
  if (!configure(env, space.enable_writes()) || !configure(env, bystander.enable_writes())) return settle(env, why);
  for (const Surface& item : all) {
    if (!env.commit(item.slot, item.descriptor, true)) return settle(env, why);
  }
  XlateCounters start;
  if (!read_counters(env, watch, &start)) return settle(env, why);

  // old physical pages, with the B clock from which no read may touch them
  std::map<uint64_t, uint64_t> retired;
  for (auto& model : env.memories) model->config.log_reads = true;

  std::vector<uint64_t> latencies;
  for (int round = 0; round < 8 && env.ok(); round++) {
    for (int k = 0; k < kPorts; k++) {
      for (int i = 0; i < 60; i++) env.issue(k, random_quad(env, k < 6 ? moving : all));
    }
    env.idle_clocks(int(50 + env.below(600)));

    // pages not read yet begin walks just before the write
    std::vector<uint64_t> old_pages;
    for (const Surface& item : moving) {
      std::vector<uint64_t> pages = space.pages(item);
      for (int i = 0; i < 2; i++) {
        uint64_t page = pages[env.below(uint32_t(pages.size()))];
        if (std::find(old_pages.begin(), old_pages.end(), space.physical(page)) != old_pages.end()) continue;
        old_pages.push_back(space.move(page));
        auto tiles = tiles_in(item, page, kXlatePageBytes);
        for (int q = 0; q < 4 && !tiles.empty(); q++) {
          auto tile = tiles[env.below(uint32_t(tiles.size()))];
          env.issue(6 + q % 2, tile_quad(item, tile.first, tile.second));
        }
      }
    }
    env.idle_clocks(int(env.below(40)));

    int walks = watch.outstanding_walks();
    uint64_t issued = env.now();
    bool answered = false;
    uint32_t mask = (1u << context) | (env.chance(0.3) ? 1u << 6 : 0u);
    env.queue_write(reg::kXlateInval, mask, 0xF, true, [&](uint32_t, uint32_t) { answered = true; });
    env.on_b = [&](const AxilOp& op, uint64_t clock) {
      if ((op.addr & 0xFFFC) != reg::kXlateInval) return;
      latencies.push_back(clock - issued);
      for (uint64_t page : old_pages) {
        const AxiReadRecord* late = watch.outstanding_in(page, kXlatePageBytes);
        if (late) {
          env.fail("read " + hex(late->addr) + " of a page given up still outstanding at the B of its invalidation");
        }
        retired[page] = clock;
        std::vector<uint8_t> garbage(kXlatePageBytes);
        for (auto& byte : garbage) byte = static_cast<uint8_t>(env.random_word());
        env.memory.write(page, garbage.size(), garbage.data());
      }
    };
    if (!env.run([&] { return answered; }, 200000, "invalidation")) return settle(env, why);
    env.on_b = nullptr;
    std::printf("round %d: %zu pages moved, %d walk reads in flight at the write, B after %llu clocks\n", round,
                old_pages.size(), walks, static_cast<unsigned long long>(latencies.back()));
    if (!env.drain()) return settle(env, why);
  }

  // a write with an empty mask is answered without waiting
  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 60; i++) env.issue(k, random_quad(env, all));
  }
  env.idle_clocks(300);
  uint64_t issued = env.now();
  uint64_t empty_latency = 0;
  if (!env.write_reg(reg::kXlateInval, 0)) return settle(env, why);
  empty_latency = env.now() - issued;
  if (!env.drain()) return settle(env, why);
  std::printf("a write with an empty mask took %llu clocks with reads in flight\n",
              static_cast<unsigned long long>(empty_latency));
  expect(empty_latency <= kUnheldLimit, "a write to XLATE_INVAL with an empty mask waited " +
                                            std::to_string(empty_latency) + " clocks",
         why);

  uint64_t late = 0;
  for (int p = 0; p < kSlices; p++) {
    for (const AxiReadRecord& read : env.memories[p]->read_log()) {
      auto page = retired.find(read.addr & kXlatePageMask);
      if (page == retired.end() || read.issued < page->second) continue;
      if (!late++) {
        expect(false, "memory port " + std::to_string(p) + " read " + hex(read.addr) + " in clock " +
                          std::to_string(read.issued) + ", after the B in clock " + std::to_string(page->second) +
                          " that gave up its page",
               why);
      }
    }
    env.memories[p]->config.log_reads = false;
  }
  std::printf("%zu pages given up, %llu reads of them after their B\n", retired.size(),
              static_cast<unsigned long long>(late));
  report_drain_bound(env, why);

  XlateCounters end;
  if (!read_counters(env, watch, &end)) return settle(env, why);
  check_counters(start, end, (1u << context) | (1u << 6), 0, why, true);
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors), why);
  return settle(env, why) && why->empty();
}

// Enable and table-base writes under traffic. A surface is read with translation off, through
// a table that maps its pages to themselves, and through one that maps them to copies. From
// the B response of each write, reads go only to the pages of the setting it made.

bool test_xlate_settings(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.drain_bound = true;
  env.set_backpressure(0.85, 0.6);
  ReadWatch watch(env);
  const int context = 5;
  AddressSpace same(env, context);
  AddressSpace copies(env, context);
  if (!expect(same.root() >> 32 == copies.root() >> 32, "the two tables differ in base bits 39:32", why)) return false;

  // each surface on pages of its own, which the tables map as a whole
  env.allocate(kXlatePageBytes);
  Surface surface = env.make_surface(660, 2, 384, 192, context);
  env.allocate(kXlatePageBytes);
  Surface compressed = coded_surface(env, 661, 128, 64, context);
  env.allocate(kXlatePageBytes);
  Surface other = env.make_surface(662, 1, 256, 64, 2);
  std::vector<Surface> own = {surface, compressed};
  std::map<uint64_t, bool> is_copy;
  for (const Surface& item : own) {
    same.identity(item);
    for (uint64_t page : copies.pages(item)) is_copy[page] = false;
    copies.mirror(item);
    for (uint64_t page : copies.pages(item)) is_copy[copies.physical(page)] = true;
  }
  for (const Surface* item : {&surface, &compressed, &other}) {
    if (!env.commit(item->slot, item->descriptor, true)) return settle(env, why);
  }
  if (!configure(env, {{reg::context(context, reg::kXlateHi), static_cast<uint32_t>(same.root() >> 32) & 0xFF}})) {
    return settle(env, why);
  }
  XlateCounters start;
  if (!read_counters(env, watch, &start)) return settle(env, why);

  // the pages a read may use: originals, copies or both while a write is in flight
  bool originals_allowed = true;
  bool copies_allowed = false;
  watch.on_issue = [&](int p, const AxiReadRecord& read) {
    auto found = is_copy.find(read.addr & kXlatePageMask);
    if (found == is_copy.end()) return;
    if (found->second ? !copies_allowed : !originals_allowed) {
      env.fail("memory port " + std::to_string(p) + " read " + hex(read.addr) + " of the " +
               (found->second ? "copies" : "originals") + ", which the setting in force does not use");
    }
  };
  auto pending_on = [&](bool copy) {
    for (const auto& page : is_copy) {
      if (page.second != copy) continue;
      const AxiReadRecord* late = watch.outstanding_in(page.first, kXlatePageBytes);
      if (late) return late;
    }
    return static_cast<const AxiReadRecord*>(nullptr);
  };

  std::vector<Surface> all = {surface, compressed, other};
  const char* names[3] = {"off", "the table of the same pages", "the table of copies"};
  int setting = 0;
  for (int round = 0; round < 12 && env.ok(); round++) {
    for (int k = 0; k < kPorts; k++) {
      for (int i = 0; i < 50; i++) env.issue(k, random_quad(env, k < 6 ? own : all));
    }
    env.idle_clocks(int(100 + env.below(500)));

    int next = (setting + 1 + int(env.below(2))) % 3;
    const AddressSpace& space = next == 2 ? copies : same;
    uint32_t value = (static_cast<uint32_t>(space.root()) & 0xFFFFF000u) | (next ? 1u : 0u);
    if (next == 0 && env.chance(0.5)) value = static_cast<uint32_t>(copies.root()) & 0xFFFFF000u;
    originals_allowed = true;
    copies_allowed = true;
    bool answered = false;
    uint64_t issued = env.now();
    env.queue_write(reg::context(context, reg::kXlate), value, 0xF, true, [&](uint32_t, uint32_t) { answered = true; });
    // Only reads that were translated are drained by the write, so reads made with translation
    // off may still reach the originals after it.
    env.on_b = [&](const AxilOp& op, uint64_t) {
      if ((op.addr & 0xFFFC) != reg::context(context, reg::kXlate)) return;
      bool copy = next == 2;
      bool old_copy = setting == 2;
      originals_allowed = !copy || setting == 0;
      copies_allowed = copy;
      if (setting == 0 || old_copy == copy) return;
      const AxiReadRecord* late = pending_on(old_copy);
      if (late) env.fail("read " + hex(late->addr) + " under the old setting still outstanding at the B of the write");
    };
    if (!env.run([&] { return answered; }, 200000, "XLATE write")) return settle(env, why);
    env.on_b = nullptr;
    std::printf("round %d: %s to %s, B after %llu clocks\n", round, names[setting], names[next],
                static_cast<unsigned long long>(env.now() - issued));
    setting = next;
    if (!env.drain()) return settle(env, why);
  }

  // the register reads back as written, and XLATE_HI on its own also invalidates
  uint32_t value = 0;
  env.read_reg(reg::context(context, reg::kXlate), &value);
  expect((value & 0xFFF) == (setting ? 1u : 0u), "XLATE reads back " + hex(value), why);
  if (!env.write_reg(reg::context(context, reg::kXlateHi), static_cast<uint32_t>(same.root() >> 32) & 0xFF)) {
    return settle(env, why);
  }
  report_drain_bound(env, why);
  XlateCounters end;
  if (!read_counters(env, watch, &end)) return settle(env, why);
  check_counters(start, end, 1u << context, 0, why, true);
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors), why);
  watch.on_issue = nullptr;
  return settle(env, why) && why->empty();
}

// reset while walks are in flight, with accesses from the first clock after each reset

bool test_xlate_reset(TopEnv& env, const Options&, std::string* why) {
  ReadWatch* watch = nullptr;
  for (int round = 0; round < 4 && env.ok(); round++) {
    delete watch;
    watch = nullptr;
    if (!env.start(4 + round, round > 0)) return settle(env, why);
    env.retire_regions();
    watch = new ReadWatch(env);
    if (round > 0) {
      // translation settings written before the reset read back as reset values
      for (int c : {0, 3, 7}) {
        env.queue_read(reg::context(c, reg::kXlate));
        env.queue_read(reg::context(c, reg::kXlateHi));
      }
      env.queue_read(reg::kXlateFault, true, [&](uint32_t, uint32_t value) {
        expect(value == 0, "XLATE_FAULT " + fault_text(value) + " after reset", why);
      });
    }
    env.set_backpressure(0.8, 0.6);
    std::vector<AddressSpace> spaces;
    std::vector<Surface> surfaces;
    for (int c : {0, 3, 7}) {
      spaces.emplace_back(env, c);
      Surface surface = c == 3 ? coded_surface(env, 320 + c, 128, 64, c)
                               : env.make_surface(320 + c, env.below(4), 256 + env.below(256), 128, c);
      spaces.back().adopt(&surface, true);
      surfaces.push_back(surface);
      for (const auto& write : spaces.back().enable_writes()) env.queue_write(write.first, write.second);
      env.queue_commit(surface.slot, surface.descriptor, true);
    }
    Surface plain = env.make_surface(330, 2, 128, 64, 4);
    surfaces.push_back(plain);
    env.queue_commit(plain.slot, plain.descriptor, true);
    if (!env.run([&env] { return env.axil.idle(); }, 40000, "configuration")) return settle(env, why);
    for (int k = 0; k < kPorts; k++) {
      for (int i = 0; i < 300; i++) env.issue(k, random_quad(env, surfaces));
    }

    // reset once walk reads are in flight, a few clocks into them
    if (!env.run([&] { return watch->outstanding_walks() > 0; }, 20000, "a walk read")) return settle(env, why);
    env.idle_clocks(int(env.below(60)));
    if (round % 2) env.queue_write(reg::kXlateInval, 0x89);
    std::printf("round %d: reset with %d walk reads and %u beats outstanding, %llu quads answered\n", round,
                watch->outstanding_walks(),
                env.memories[0]->outstanding_beats() + env.memories[1]->outstanding_beats() +
                    env.memories[2]->outstanding_beats() + env.memories[3]->outstanding_beats(),
                static_cast<unsigned long long>(env.total_answered()));
  }
  delete watch;
  if (!env.ok()) return settle(env, why);

  // the last round runs to the end after a reset of its own
  if (!env.start(5, true)) return settle(env, why);
  env.retire_regions();
  AddressSpace space(env, 2);
  Surface surface = env.make_surface(340, 2, 256, 128, 2);
  space.adopt(&surface, true);
  env.queue_write(space.enable_writes()[0].first, space.enable_writes()[0].second);
  env.queue_write(space.enable_writes()[1].first, space.enable_writes()[1].second);
  env.queue_commit(surface.slot, surface.descriptor, true);
  if (!env.run([&env] { return env.axil.idle(); }, 40000, "configuration")) return settle(env, why);
  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 150; i++) env.issue(k, env.scattered(surface));
  }
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

// A metadata line that covers two pages. The entry of a tile on the first page misses the
// line and its walk faults, while entries of tiles on the second page wait on that line for
// their codes. They must get them, and the faulting tile its errors, without a hang.

bool test_xlate_meta_fault(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  ReadWatch watch(env);
  const int context = 6;
  AddressSpace space(env, context);
  if (!configure(env, space.enable_writes())) return settle(env, why);
  std::map<int, LaneTally> tally;
  tally_answers(env, &tally);
  XlateCounters start;
  if (!read_counters(env, watch, &start)) return settle(env, why);

  uint64_t meta_reads = 0;
  watch.on_issue = [&](int, const AxiReadRecord& read) {
    TopEnv::RegionKind kind;
    int owner = -1;
    uint64_t address = 0;
    if (env.describe(read.addr, &kind, &owner, &address) && kind == TopEnv::kMetadata) meta_reads++;
  };

  int tag = 1;
  for (int round = 0; round < 6 && env.ok(); round++) {
    bool level1 = round % 2 == 1;
    Surface surface = coded_surface(env, 690 + round, 256, 64, context);

    // the first metadata line covers 8 KiB of each page: below a page boundary, or below a
    // 256 MiB boundary when the level-1 entry is the invalid one
    uint64_t span = surface.data_bytes() + 2 * kXlatePageBytes;
    uint64_t base = level1 ? (((env.allocate_virtual(span + (uint64_t(1) << 28)) >> 28) + 1) << 28) - 0x2000
                           : env.allocate_virtual(span) + kXlatePageBytes - 0x2000;
    space.adopt(&surface, true, base);
    uint64_t first_page = base & kXlatePageMask;
    if (level1) {
      space.unmap_table(first_page);
    } else {
      space.unmap(first_page);
    }
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    if (!env.write_reg(reg::kXlateInval, 1u << context)) return settle(env, why);

    // tiles of the first metadata line, on either side of the boundary, in one slice
    auto below = tiles_in(surface, base, 0x2000);
    auto above = tiles_in(surface, first_page + kXlatePageBytes, 0x2000);
    auto faulting = below[env.below(uint32_t(below.size()))];
    uint32_t slice = slice_of(tile_address(surface, faulting.first, faulting.second));
    std::vector<std::pair<uint32_t, uint32_t>> waiting;
    for (const auto& tile : above) {
      if (slice_of(tile_address(surface, tile.first, tile.second)) == slice) waiting.push_back(tile);
    }
    if (!expect(!waiting.empty(), "no tile above the boundary shares the slice", why)) break;

    int failing_tag = tag++;
    int waiting_tag = tag++;
    env.issue(0, tile_quad(surface, faulting.first, faulting.second), failing_tag);
    env.idle_clocks(int(2 + env.below(12)));
    for (size_t i = 0; i < waiting.size() && i < 14; i++) {
      env.issue(1 + int(i % (kPorts - 1)), tile_quad(surface, waiting[i].first, waiting[i].second), waiting_tag);
    }
    if (!env.drain(40000)) return settle(env, why);
    std::printf("round %d (%s): tile (%u,%u) faults in slice %u, %zu tiles wait on its metadata line\n", round,
                level1 ? "level 1" : "level 2", faulting.first, faulting.second, slice, std::min<size_t>(waiting.size(), 14));
    expect(tally[failing_tag].errors == tally[failing_tag].lanes, "lanes of the faulting tile answered", why);
    expect(tally[waiting_tag].lanes > 0 && tally[waiting_tag].errors == 0,
           std::to_string(tally[waiting_tag].errors) + " lanes failed that waited on the metadata line", why);
    uint32_t fault = read_fault(env);
    uint32_t expected = fault_word(context, first_page, level1 ? kFaultLevel1 : kFaultLevel2);
    expect(fault == expected, "XLATE_FAULT " + fault_text(fault) + ", expected " + fault_text(expected), why);
    env.write_reg(reg::kErrStatus, kErrXlateBit);
  }
  std::printf("%llu metadata reads\n", static_cast<unsigned long long>(meta_reads));

  XlateCounters end;
  if (!read_counters(env, watch, &end)) return settle(env, why);
  check_counters(start, end, 1u << context, 1u << context, why);
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors) + " left after the faults were cleared", why);
  watch.on_issue = nullptr;
  env.on_answer = nullptr;
  return settle(env, why) && why->empty();
}

// An entry joins the walk that another entry of its page started, while the metadata read it
// issued for a line of its own is held in memory. The walk faults, so the entry fails with that
// read still outstanding. Tiles of the next page wait on the same line and must take their
// codes from it, and the two failed tiles read correctly once their page is mapped again.

bool test_xlate_meta_open(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.set_memory(100, 200, 1.0, 1.0);
  ReadWatch watch(env);
  const int context = 4;
  const int held_latency = 3000;
  const int table_latency = 20;
  const uint64_t line_bytes = 0x4000;
  AddressSpace space(env, context);
  if (!configure(env, space.enable_writes())) return settle(env, why);
  std::map<int, LaneTally> tally;
  tally_answers(env, &tally);
  XlateCounters start;
  if (!read_counters(env, watch, &start)) return settle(env, why);

  // reads of the context in the slice of the round
  struct SeenRead {
    TopEnv::RegionKind kind;
    uint64_t addr;
    uint32_t id;
    uint64_t issued;
    uint64_t finished;
  };
  std::map<uint64_t, SeenRead> seen;
  uint32_t slice = 0;
  uint64_t held_line = UINT64_MAX;
  watch.on_issue = [&](int p, const AxiReadRecord& read) {
    TopEnv::RegionKind kind;
    int owner = -1;
    uint64_t address = 0;
    if (p != int(slice) || !env.describe(read.addr, &kind, &owner, &address) || owner != context) return;
    seen[read.serial] = {kind, read.addr, read.id, read.issued, UINT64_MAX};
  };
  watch.on_last_beat = [&](int p, const AxiReadRecord& read) {
    auto found = seen.find(read.serial);
    if (p == int(slice) && found != seen.end()) found->second.finished = env.now();
  };

  // the held metadata line stays in memory for long, and page table reads return quickly
  for (auto& model : env.memories) {
    model->latency_of = [&](const AxiReadRecord& read) {
      if ((read.addr & ~uint64_t(31)) == held_line) return held_latency;
      TopEnv::RegionKind kind;
      int owner = -1;
      uint64_t address = 0;
      if (env.describe(read.addr, &kind, &owner, &address) && kind == TopEnv::kPageTable) return table_latency;
      return -1;
    };
  }
  struct HookGuard {
    TopEnv& env;
    ~HookGuard() {
      for (auto& model : env.memories) model->latency_of = nullptr;
      env.on_answer = nullptr;
    }
  } guard{env};

  int tag = 1;
  for (int round = 0; round < 4 && env.ok(); round++) {
    bool level1 = round % 2 == 1;
    Surface surface = coded_surface(env, 720 + round, 256, 64, context);

    // Metadata line 0 lies within the first page and line 1 straddles the page boundary, so
    // the walking tile, the held tile and the waiting tiles sit on lines 0, 1 and 1.
    uint64_t span = surface.data_bytes() + 2 * kXlatePageBytes;
    uint64_t first_page = level1 ? (((env.allocate_virtual(span + (uint64_t(1) << 28)) >> 28) + 1) << 28) - kXlatePageBytes
                                 : env.allocate_virtual(span);
    uint64_t base = first_page + kXlatePageBytes - line_bytes - 0x2000;
    uint64_t boundary = first_page + kXlatePageBytes;
    Surface placed = surface;
    placed.descriptor.base = base;
    auto walking_tiles = tiles_in(placed, base, line_bytes);
    auto held_tiles = tiles_in(placed, base + line_bytes, boundary - base - line_bytes);
    auto beyond_tiles = tiles_in(placed, boundary, 0x2000);

    // the held tile picks the slice, which the other tiles must share
    std::pair<uint32_t, uint32_t> walking;
    std::pair<uint32_t, uint32_t> held;
    std::vector<std::pair<uint32_t, uint32_t>> waiting;
    size_t offset = env.below(uint32_t(held_tiles.size()));
    for (size_t i = 0; i < held_tiles.size() && waiting.empty(); i++) {
      held = held_tiles[(offset + i) % held_tiles.size()];
      slice = slice_of(tile_address(placed, held.first, held.second));
      std::vector<std::pair<uint32_t, uint32_t>> walkers;
      for (const auto& tile : walking_tiles) {
        if (slice_of(tile_address(placed, tile.first, tile.second)) == slice) walkers.push_back(tile);
      }
      if (walkers.empty()) continue;
      walking = walkers[env.below(uint32_t(walkers.size()))];
      for (const auto& tile : beyond_tiles) {
        if (slice_of(tile_address(placed, tile.first, tile.second)) == slice && waiting.size() < 6) waiting.push_back(tile);
      }
    }
    if (!expect(!waiting.empty(), "no three tiles of the metadata lines share a slice", why)) break;

    // both failing tiles are raw, so that no lane of theirs can be answered from a code
    write_tile(env, surface, walking.first, walking.second, 3);
    write_tile(env, surface, held.first, held.second, 3);
    space.adopt(&surface, true, base);
    uint64_t physical_page = space.physical(first_page);
    if (level1) {
      space.unmap_table(first_page);
    } else {
      space.unmap(first_page);
    }
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    if (!env.write_reg(reg::kXlateInval, 1u << context)) return settle(env, why);

    auto line_of = [&](const std::pair<uint32_t, uint32_t>& tile) {
      return (surface.descriptor.meta + (tile_offset(surface.descriptor, tile.first, tile.second) >> 9)) & ~uint64_t(31);
    };
    uint64_t walking_line = line_of(walking);
    held_line = line_of(held);
    seen.clear();

    int walking_tag = tag++;
    int held_tag = tag++;
    int waiting_tag = tag++;
    env.issue(0, tile_quad(surface, walking.first, walking.second), walking_tag);
    env.idle_clocks(4);
    env.issue(1, tile_quad(surface, held.first, held.second), held_tag);
    env.idle_clocks(30);
    for (size_t i = 0; i < waiting.size(); i++) {
      env.issue(2 + int(i), tile_quad(surface, waiting[i].first, waiting[i].second), waiting_tag);
    }
    if (!env.drain(40000)) return settle(env, why);

    expect(tally[walking_tag].lanes > 0 && tally[walking_tag].errors == tally[walking_tag].lanes,
           "lanes of the tile that started the faulting walk answered", why);
    expect(tally[held_tag].lanes > 0 && tally[held_tag].errors == tally[held_tag].lanes,
           "lanes of the tile that joined the faulting walk answered", why);
    expect(tally[waiting_tag].lanes > 0 && tally[waiting_tag].errors == 0,
           std::to_string(tally[waiting_tag].errors) + " lanes failed that waited on the held metadata line", why);
    uint32_t fault = read_fault(env);
    uint32_t expected = fault_word(context, first_page, level1 ? kFaultLevel1 : kFaultLevel2);
    expect(fault == expected, "XLATE_FAULT " + fault_text(fault) + ", expected " + fault_text(expected), why);

    // The case is seen at the port: one read of each line, walk reads only under the ID of the
    // walking tile's metadata read, and the held line still out when the last of them returned.
    const SeenRead* walking_meta = nullptr;
    const SeenRead* held_meta = nullptr;
    int walking_meta_reads = 0;
    int held_meta_reads = 0;
    for (const auto& entry : seen) {
      if (entry.second.kind != TopEnv::kMetadata) continue;
      uint64_t line = entry.second.addr & ~uint64_t(31);
      if (line == walking_line) {
        walking_meta = &entry.second;
        walking_meta_reads++;
      }
      if (line == held_line) {
        held_meta = &entry.second;
        held_meta_reads++;
      }
    }
    if (!expect(walking_meta_reads == 1 && held_meta_reads == 1,
                std::to_string(walking_meta_reads) + " reads of the walking tile's metadata line and " +
                    std::to_string(held_meta_reads) + " of the held one, expected one each",
                why)) {
      break;
    }
    int walk_reads = 0;
    int held_walk_reads = 0;
    uint64_t answered = 0;
    for (const auto& entry : seen) {
      if (entry.second.kind != TopEnv::kPageTable) continue;
      if (entry.second.id == held_meta->id) held_walk_reads++;
      if (entry.second.id != walking_meta->id || entry.second.issued < walking_meta->issued) continue;
      walk_reads++;
      answered = std::max(answered, entry.second.finished);
    }
    std::printf("round %d (%s): tile (%u,%u) joined the walk of tile (%u,%u) in slice %u, its metadata read "
                "out from clock %llu to %llu, %d walk reads answered by %llu, %zu tiles waited on the line\n",
                round, level1 ? "level 1" : "level 2", held.first, held.second, walking.first, walking.second, slice,
                static_cast<unsigned long long>(held_meta->issued), static_cast<unsigned long long>(held_meta->finished),
                walk_reads, static_cast<unsigned long long>(answered), waiting.size());
    expect(walk_reads > 0 && held_walk_reads == 0,
           std::to_string(walk_reads) + " walk reads under the walking tile's ID and " + std::to_string(held_walk_reads) +
               " under the held tile's, so the held tile did not join the walk",
           why);
    expect(held_meta->issued < answered && answered < held_meta->finished,
           "the held metadata read was not outstanding when the faulting walk was answered", why);

    // mapped again, both tiles read their data, so nothing of the failed entries was installed
    if (level1) {
      space.map_table(first_page);
    } else {
      space.map(first_page, physical_page);
    }
    if (!env.write_reg(reg::kXlateInval, 1u << context)) return settle(env, why);
    if (!env.write_reg(reg::kErrStatus, kErrXlateBit)) return settle(env, why);
    held_line = UINT64_MAX;
    int again_tag = tag++;
    env.issue(0, tile_quad(surface, walking.first, walking.second), again_tag);
    env.issue(1, tile_quad(surface, held.first, held.second), again_tag);
    if (!env.drain(40000)) return settle(env, why);
    expect(tally[again_tag].lanes > 0 && tally[again_tag].errors == 0,
           std::to_string(tally[again_tag].errors) + " lanes failed after their page was mapped again", why);
  }

  XlateCounters end;
  if (!read_counters(env, watch, &end)) return settle(env, why);
  check_counters(start, end, 1u << context, 1u << context, why);
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors) + " left after the faults were cleared", why);
  watch.on_issue = nullptr;
  watch.on_last_beat = nullptr;
  return settle(env, why) && why->empty();
}

// An entry misses its metadata line and starts a walk for its tile page, whose read waits for
// tokens. The line says constant, so the entry is done before the walk read is issued, while
// another context keeps every other entry of the slice busy. The entry must keep its ID until
// the walk read has returned, so the walk beat never lands in another context's fill.

bool test_xlate_id_hold(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.set_memory(150, 300, 1.0, 0.9);
  ReadWatch watch(env);
  const int context = 6;
  const int streamer = 7;
  const int slice = 0;
  const int rounds = 8;
  AddressSpace space(env, context);

  // 64 tiles across, so a page holds about four tile rows and a metadata line one
  Surface surface = coded_surface(env, 700, 512, 8 * 4 * (rounds + 2), context);
  space.adopt(&surface, true);
  Surface stream = tile_surface(env, 701, streamer, 256);
  std::vector<uint64_t> pages = space.pages(surface);
  auto slice_tiles = [&](uint64_t page) {
    std::vector<std::pair<uint32_t, uint32_t>> tiles;
    for (const auto& tile : tiles_in(surface, page, kXlatePageBytes)) {
      if (slice_of(tile_address(surface, tile.first, tile.second)) == uint32_t(slice)) tiles.push_back(tile);
    }
    return tiles;
  };
  auto line_of = [&](const std::pair<uint32_t, uint32_t>& tile) {
    return tile_offset(surface.descriptor, tile.first, tile.second) >> 14;
  };

  // The tiles of the first page are raw, and one of each metadata line is read ahead, so
  // their lines and page are resident and each of their reads spends eight tokens at once.
  // Each round's constant tile has a page and a metadata line of its own.
  std::vector<std::pair<uint32_t, uint32_t>> raw_tiles = slice_tiles(pages[0]);
  std::vector<std::pair<uint32_t, uint32_t>> warm_tiles;
  std::set<uint64_t> warm_lines;
  for (const auto& tile : raw_tiles) {
    write_meta_code(env.memory, surface.descriptor, tile_offset(surface.descriptor, tile.first, tile.second), kCodeRaw);
    if (warm_lines.insert(line_of(tile)).second) warm_tiles.push_back(tile);
  }
  std::vector<std::pair<uint32_t, uint32_t>> constant_tiles;
  std::set<uint64_t> used_lines = warm_lines;
  for (size_t p = 2; p < pages.size() && constant_tiles.size() < size_t(rounds); p++) {
    for (const auto& tile : slice_tiles(pages[p])) {
      if (!used_lines.insert(line_of(tile)).second) continue;
      write_meta_code(env.memory, surface.descriptor, tile_offset(surface.descriptor, tile.first, tile.second),
                      kCodeConstant);
      constant_tiles.push_back(tile);
      break;
    }
  }
  if (!expect(constant_tiles.size() == size_t(rounds) && raw_tiles.size() > warm_tiles.size() + size_t(rounds),
              "too few tiles in the slice", why)) {
    return false;
  }

  if (!configure(env, {{reg::context(context, reg::kTbDepth), 8}, {reg::context(context, reg::kTbRate), 1}})) {
    return settle(env, why);
  }
  if (!configure(env, space.enable_writes())) return settle(env, why);
  for (const Surface* item : {&surface, &stream}) {
    if (!env.commit(item->slot, item->descriptor, true)) return settle(env, why);
  }
  XlateCounters start;
  if (!read_counters(env, watch, &start)) return settle(env, why);

  TileLoop loop(stream, 0, uint64_t(256) * kTilesAcross, slice);
  std::vector<int> stream_ports = {2, 3, 4, 5, 6, 7};
  auto keep_streaming = [&] {
    for (int k : stream_ports) {
      while (env.port[k].queue.size() < 16) env.issue(k, loop.next(env));
    }
  };
  auto run_for = [&](int clocks) {
    for (int i = 0; i < clocks && env.ok(); i++) {
      keep_streaming();
      env.step();
    }
  };
  std::map<int, uint64_t> answered;
  env.on_answer = [&answered](int, const Pending& pending, const QuadResponse&, uint64_t clock) {
    if (pending.tag > 0) answered[pending.tag] = clock;
  };
  std::vector<uint64_t> walk_issued;
  watch.on_issue = [&](int p, const AxiReadRecord& read) {
    TopEnv::RegionKind kind;
    int owner = -1;
    uint64_t address = 0;
    if (p == slice && env.describe(read.addr, &kind, &owner, &address) && kind == TopEnv::kPageTable &&
        owner == context) {
      walk_issued.push_back(read.issued);
    }
  };

  // warm the raw lines and page, and let the streamer fill the slice, with the bucket refilled
  for (const auto& tile : warm_tiles) env.issue(0, tile_quad(surface, tile.first, tile.second));
  run_for(4000);

  int late = 0;
  size_t next_raw = 0;
  for (int round = 0; round < rounds && env.ok(); round++) {
    while (next_raw < raw_tiles.size() &&
           std::find(warm_tiles.begin(), warm_tiles.end(), raw_tiles[next_raw]) != warm_tiles.end()) {
      next_raw++;
    }
    const auto& raw = raw_tiles[next_raw++];
    const auto& constant = constant_tiles[size_t(round)];
    size_t walks_before = walk_issued.size();
    env.issue(0, tile_quad(surface, raw.first, raw.second), 2 * round + 1);
    env.idle_clocks(2);
    env.issue(1, tile_quad(surface, constant.first, constant.second), 2 * round + 2);
    bool done = env.run(
        [&] {
          keep_streaming();
          return !env.port[0].busy() && !env.port[1].busy();
        },
        40000, "the tiles of round " + std::to_string(round));
    if (!done) return settle(env, why);

    // the bucket refills at one beat in 256 clocks
    run_for(3000);
    uint64_t answer = answered[2 * round + 2];
    int after = 0;
    for (size_t i = walks_before; i < walk_issued.size(); i++) after += walk_issued[i] > answer;
    late += after;
    std::printf("round %d: constant tile answered at %llu, %zu walk reads, %d of them after it\n", round,
                static_cast<unsigned long long>(answer), walk_issued.size() - walks_before, after);
  }
  for (auto& client : env.port) client.queue.clear();
  if (!env.drain()) return settle(env, why);
  std::printf("%d walk reads issued after the constant tile of their entry was answered\n", late);
  expect(late > 0, "no walk read left after its constant tile was answered, so no entry had to keep its ID", why);

  XlateCounters end;
  if (!read_counters(env, watch, &end)) return settle(env, why);
  check_counters(start, end, 1u << context, 0, why);
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors), why);
  watch.on_issue = nullptr;
  env.on_answer = nullptr;
  return settle(env, why) && why->empty();
}

// the targets with translation on

namespace {

// every surface of the test in one context's space, each page mapped ahead of use
SurfacePrepare translate_into(TopEnv& env, std::map<int, AddressSpace>* spaces, bool scatter) {
  return [&env, spaces, scatter](Surface* surface) {
    int context = static_cast<int>(surface->descriptor.context);
    auto found = spaces->find(context);
    if (found == spaces->end()) found = spaces->emplace(context, AddressSpace(env, context)).first;
    found->second.adopt(surface, scatter);
    return found->second.enable_writes();
  };
}

}  // namespace

// a compressed miss with its tile pages translated and resident costs at most 4 clocks more
// than a raw one
bool test_xlate_fill_cost(TopEnv& env, const Options&, std::string* why) {
  std::map<int, AddressSpace> spaces;
  return run_fill_cost(env, why, translate_into(env, &spaces, true));
}

// walk reads of a context against the slice and page pairs that its tile reads needed
bool check_walks(const ReadWatch& watch, int context, std::string* why) {
  uint64_t pairs = watch.pages[context].size();
  std::printf("context %d: %llu walk reads for %llu slice and page pairs of translated tile reads\n", context,
              static_cast<unsigned long long>(watch.walk_reads[context]), static_cast<unsigned long long>(pairs));
  return expect(pairs > 0 && watch.walk_reads[context] >= pairs,
                "context " + std::to_string(context) + " made " + std::to_string(watch.walk_reads[context]) +
                    " walk reads for pages read in " + std::to_string(pairs) + " slice and page pairs",
                why);
}

// the streamer enters a new page every 256 tiles and must walk it in every slice
bool test_xlate_isolation(TopEnv& env, const Options& options, std::string* why) {
  std::map<int, AddressSpace> spaces;
  ReadWatch watch(env);
  bool passed = compare_isolation(env, options, "the translated streamer", nullptr, why,
                                  translate_into(env, &spaces, false));
  return check_walks(watch, 1, why) && passed;
}

bool test_xlate_fairness(TopEnv& env, const Options& options, std::string* why) {
  std::map<int, AddressSpace> spaces;
  ReadWatch watch(env);
  bool passed = run_fairness(env, options, why, translate_into(env, &spaces, false));
  bool walked = check_walks(watch, 0, why);
  return check_walks(watch, 1, why) && walked && passed;
}

bool test_xlate_throughput(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start()) return settle(env, why);
  std::map<int, AddressSpace> spaces;
  return run_throughput(env, options, why, translate_into(env, &spaces, true));
}

}  // namespace top
