#include <algorithm>
#include <cinttypes>
#include <vector>

#include "test_list.h"
#include "xlate_env.h"

namespace {

using xlate::Entry;
using xlate::Env;
using xlate::MemoryRead;
using xlate::WalkRead;

constexpr uint64_t kWait = 20000;

bool resolved(const Entry& entry) {
  return entry.tile == xlate::kLeft || entry.tile == xlate::kTileDone || entry.tile == xlate::kFailed;
}

bool all_resolved(Env& env, const std::vector<int>& ids) {
  for (int id : ids) {
    if (!resolved(env.last(id))) return false;
  }
  return true;
}

bool settle(Env& env, const std::vector<int>& ids) {
  if (env.wait_until([&] { return all_resolved(env, ids); }, kWait)) return true;
  env.fail("tile reads neither left the unit nor failed");
  return false;
}

// tables for every context, translation on where the mask says so
void setup(Env& env, uint8_t translated, int regions = 3, int pages = 12, double invalid_regions = 0,
           double invalid_pages = 0) {
  for (int ctx = 0; ctx < xlate::kContexts; ctx++) {
    env.build_space(ctx, regions, pages, invalid_regions, invalid_pages);
    env.configure(ctx, (translated >> ctx) & 1, xlate::kFresh);
  }
  env.reset(4);
}

// a page of the context whose walk ends as asked, or -1
int64_t page_with(Env& env, int ctx, xlate::Outcome outcome) {
  for (uint32_t page : env.space(ctx).pages) {
    if (env.tables(ctx).translate(static_cast<uint64_t>(page) << 16).outcome == outcome) return page;
  }
  return -1;
}

std::vector<WalkRead> walk_reads_since(const Env& env, size_t first, int ctx, int64_t page = -1) {
  std::vector<WalkRead> reads;
  for (size_t index = first; index < env.walk_reads().size(); index++) {
    const WalkRead& read = env.walk_reads()[index];
    if (read.ctx == ctx && (page < 0 || read.page == page)) reads.push_back(read);
  }
  return reads;
}

int reports_of(const Env& env, int ctx, uint32_t page, int kind) {
  int count = 0;
  for (const auto& report : env.fault_reports()) count += report.ctx == ctx && report.page == page && report.kind == kind;
  return count;
}

// one tile read alone, returning the clocks from its lookup to m_rd, or -1 if it failed
int64_t single(Env& env, int ctx, uint64_t va, bool meta = false) {
  int id = env.read(ctx, va, meta, true);
  if (id < 0) {
    env.fail("no free ID");
    return -1;
  }
  if (!settle(env, {id})) return -1;
  if (!env.wait_until([&] { return env.id_free(id); }, kWait)) {
    env.fail(text("ID %d not freed", id));
    return -1;
  }
  const Entry& entry = env.last(id);
  if (entry.tile == xlate::kFailed) return -1;
  return static_cast<int64_t>(entry.left - entry.taken);
}

void quiet_memory(Env& env, int walk_latency, int data_latency) {
  env.latency_of = [walk_latency, data_latency](const MemoryRead& read) {
    return read.walk >= 0 ? walk_latency : data_latency;
  };
}

// translation off and metadata reads in the clock they are taken, hits one clock later

void test_pass_hit(Env& env) {
  setup(env, 0xf0);
  env.knobs.generate_rate = 0.6;
  env.knobs.active = 0x0f;
  env.knobs.ids_per_ctx = 8;
  env.knobs.meta_share = 0.5;
  quiet_memory(env, 20, 20);

  for (int ctx = 4; ctx < 8; ctx++) {
    uint32_t page = env.pick_page(ctx, true);
    if (single(env, ctx, env.tile_address(page)) < 1) env.fail("walk of a mapped page did not translate");

    // other contexts stream pass-through reads, which never hold back a hit
    for (int count = 0; count < 8; count++) {
      int64_t delay = single(env, ctx, env.tile_address(page), count % 2 == 1);
      if (delay != 1) {
        env.fail(text("micro-TLB hit of context %d reached m_rd %" PRId64 " clocks after its lookup, expected 1", ctx,
                      delay));
      }
    }

    // a metadata read of a context with translation on passes at once
    int id = env.read(ctx, 0, true, false);
    if (id < 0 || !env.wait_until([&] { return env.last(id).meta_presented; }, 100)) env.fail("metadata read not taken");
  }
  env.drain(kWait);
}

// several misses on one page share one walk, the level-1 entry is kept for the next walk

void test_merge(Env& env) {
  setup(env, 0x04);
  quiet_memory(env, 150, 30);
  const int ctx = 2;
  uint32_t page = env.pick_page(ctx, true);
  size_t first = env.walk_reads().size();
  int pulses = env.walk_pulses(ctx);
  std::vector<int> ids;
  for (int count = 0; count < 6; count++) {
    ids.push_back(env.read(ctx, env.tile_address(page), count % 2 == 0, true));
    env.run(1 + count * 3);
  }
  if (!settle(env, ids)) return;

  std::vector<WalkRead> reads = walk_reads_since(env, first, ctx);
  if (reads.size() != 2 || reads[0].level != 1 || reads[1].level != 2) {
    env.fail(text("six misses of one page made %zu walk reads, expected one level-1 and one level-2 read", reads.size()));
    return;
  }
  if (reads[0].id != ids[0] || reads[1].id != ids[0]) {
    env.fail(text("walk reads under IDs %d and %d, the first miss was ID %d", reads[0].id, reads[1].id, ids[0]));
  }
  if (env.walk_pulses(ctx) - pulses != 1) env.fail("walk_valid pulsed other than once for one walk");
  uint64_t answer = reads[1].returned;
  uint64_t latest = 0;
  for (int id : ids) {
    const Entry& entry = env.last(id);
    if (entry.tile == xlate::kFailed) env.fail(text("ID %d failed on a mapped page", id));
    if (entry.left < answer) env.fail(text("ID %d left before the walk answer", id));
    latest = std::max(latest, entry.left);
  }
  std::printf("  six waiters released within %" PRIu64 " clocks of the level-2 beat\n", latest - answer);
  if (latest > answer + 32) env.fail("waiters released more than 32 clocks after the walk answer");
  if (!env.drain(kWait)) return;

  // the next page of the same region needs the level-2 read only
  uint32_t neighbour = page;
  for (uint32_t candidate : env.space(ctx).pages) {
    if (candidate != page && (candidate >> 12) == (page >> 12) &&
        env.tables(ctx).translate(static_cast<uint64_t>(candidate) << 16).outcome == xlate::kMapped) {
      neighbour = candidate;
      break;
    }
  }
  if (neighbour == page) {
    env.fail("no second mapped page in the region");
    return;
  }
  first = env.walk_reads().size();
  if (single(env, ctx, env.tile_address(neighbour)) < 1) env.fail("second page of the region did not translate");
  reads = walk_reads_since(env, first, ctx);
  if (reads.size() != 1 || reads[0].level != 2) {
    env.fail(text("walk of a page whose level-1 entry is cached made %zu reads, expected one level-2 read",
                  reads.size()));
  }

  // a page of another region reads its level-1 entry again
  uint32_t other = neighbour;
  for (uint32_t candidate : env.space(ctx).pages) {
    if ((candidate >> 12) != (page >> 12) &&
        env.tables(ctx).translate(static_cast<uint64_t>(candidate) << 16).outcome == xlate::kMapped) {
      other = candidate;
      break;
    }
  }
  if (other != neighbour) {
    first = env.walk_reads().size();
    single(env, ctx, env.tile_address(other));
    reads = walk_reads_since(env, first, ctx);
    if (reads.size() != 2 || reads[0].level != 1) env.fail("walk of another region did not read its level-1 entry");
  }
  env.drain(kWait);
}

// both walk slots of a context busy: later misses wait in order, other contexts go on

void test_slots(Env& env) {
  setup(env, 0x18, 3, 16);
  const int ctx = 3;
  env.latency_of = [](const MemoryRead& read) { return read.walk >= 0 && read.ctx == 3 ? 200 : 20; };
  std::vector<uint32_t> pages;
  while (pages.size() < 5) {
    uint32_t page = env.pick_page(ctx, true);
    if (std::find(pages.begin(), pages.end(), page) == pages.end()) pages.push_back(page);
  }
  size_t first = env.walk_reads().size();
  std::vector<int> ids;
  for (uint32_t page : pages) {
    ids.push_back(env.read(ctx, env.tile_address(page), false, true));
    env.run(2);
  }
  env.run(20);
  int other = env.read(4, env.tile_address(env.pick_page(4, true)), false, true);
  if (!settle(env, {other})) return;
  uint64_t other_left = env.last(other).left;
  if (!settle(env, ids)) return;

  std::vector<WalkRead> reads = walk_reads_since(env, first, ctx);
  std::vector<uint64_t> start(pages.size(), UINT64_MAX);
  uint64_t first_answer = UINT64_MAX;
  for (const WalkRead& read : reads) {
    for (size_t index = 0; index < pages.size(); index++) {
      if (read.page == pages[index]) start[index] = std::min(start[index], read.clock);
    }
    if (read.returned) first_answer = std::min(first_answer, read.returned);
  }
  // Two slots that free in neighbouring clocks may send their first reads in either order, as a
  // walk that starts at level 2 has its read ready sooner, so the start order allows 2 clocks.
  for (size_t index = 1; index < pages.size(); index++) {
    if (start[index] + 2 < start[index - 1]) {
      env.fail(text("walk of the miss taken %zu-th started before the one taken before it", index + 1));
    }
  }
  if (start[2] <= first_answer) env.fail("third walk started while both slots were busy");
  if (other_left > first_answer) {
    env.fail(text("context 4 read left at clock %" PRIu64 ", after context 3's first walk beat at %" PRIu64, other_left,
                  first_answer));
  }
  env.drain(kWait);
}

// misses of one page queued behind two busy slots: the first to get a slot walks, the others join
// it, and each is released or failed once, also when the slot is used again
void test_slot_queue(Env& env) {
  setup(env, 0x08, 3, 24, 0.0, 0.3);
  const int ctx = 3;
  env.latency_of = [](const MemoryRead& read) { return read.walk >= 0 ? 150 : 20; };
  int64_t unmapped = page_with(env, ctx, xlate::kLevel2Invalid);
  if (unmapped < 0) {
    env.fail("no unmapped page");
    return;
  }
  for (int mapped = 0; mapped < 2; mapped++) {
    std::vector<uint32_t> pages;
    while (pages.size() < 4) {
      uint32_t page = env.pick_page(ctx, true);
      if (std::find(pages.begin(), pages.end(), page) == pages.end()) pages.push_back(page);
    }
    uint32_t shared = mapped ? pages[2] : static_cast<uint32_t>(unmapped);
    std::vector<int> ids;
    ids.push_back(env.read(ctx, env.tile_address(pages[0]), false, true));
    ids.push_back(env.read(ctx, env.tile_address(pages[1]), false, true));
    env.run(4);
    for (int count = 0; count < 3; count++) {
      ids.push_back(env.read(ctx, env.tile_address(shared), false, true));
      env.run(2);
    }
    ids.push_back(env.read(ctx, env.tile_address(pages[3]), false, true));
    if (!settle(env, ids)) return;
    env.run(600);
    if (!env.drain(kWait)) {
      env.fail(text("case: %s page behind two busy slots", mapped ? "mapped" : "unmapped"));
      return;
    }
  }
}

// The same with the answer of the queued page's walk placed around the clock in which the other
// slot frees and the next queued miss takes it.
void test_slot_race(Env& env) {
  setup(env, 0x08, 1, 40, 0.0, 0.2);
  const int ctx = 3;
  int64_t unmapped = page_with(env, ctx, xlate::kLevel2Invalid);
  if (unmapped < 0) {
    env.fail("no unmapped page");
    return;
  }
  uint64_t other_due = 0;
  uint32_t pages[4] = {};
  int offset = 0;
  env.latency_of = [&](const MemoryRead& read) {
    if (read.walk < 0) return 20;
    uint32_t page = env.walk_reads()[read.log].page;
    uint64_t issue = env.now();
    if (page == pages[0]) return 100;
    if (page == pages[1]) {
      other_due = issue + 130;
      return 130;
    }
    if (page == pages[2]) return static_cast<int>(std::max<int64_t>(5, static_cast<int64_t>(other_due + offset - issue)));
    return 20;
  };
  int cases = 0;
  for (int mapped = 0; mapped < 2; mapped++) {
    for (offset = -4; offset <= 4; offset++) {
      std::vector<uint32_t> chosen;
      while (chosen.size() < 4) {
        uint32_t page = env.pick_page(ctx, true);
        if (std::find(chosen.begin(), chosen.end(), page) == chosen.end()) chosen.push_back(page);
      }
      pages[0] = chosen[0];
      pages[1] = chosen[1];
      pages[2] = mapped ? chosen[2] : static_cast<uint32_t>(unmapped);
      pages[3] = chosen[3];

      // the level-1 entry is loaded first, so every walk is one level-2 read
      single(env, ctx, env.tile_address(chosen[3]));
      std::vector<int> ids;
      ids.push_back(env.read(ctx, env.tile_address(pages[0]), false, true));
      ids.push_back(env.read(ctx, env.tile_address(pages[1]), false, true));
      env.run(4);
      ids.push_back(env.read(ctx, env.tile_address(pages[2]), false, true));
      env.run(1);
      ids.push_back(env.read(ctx, env.tile_address(pages[2]), false, true));
      env.run(1);
      // a page beside the space, whose level-2 entry was never written, so its walk faults
      ids.push_back(env.read(ctx, env.tile_address(pages[3] ^ 0x800), false, true));
      env.run(1);
      ids.push_back(env.read(ctx, env.tile_address(pages[2]), false, true));
      if (!settle(env, ids)) return;
      env.run(400);
      if (!env.drain(kWait)) {
        env.fail(text("case: %s page answering %d clocks after the other slot", mapped ? "mapped" : "unmapped", offset));
        return;
      }
      env.invalidate(1 << ctx, xlate::kKeep);
      if (!env.drain(kWait)) return;
      cases++;
    }
  }
  std::printf("  %d cases\n", cases);
}

// Sixty misses of one context on different pages behind slow walks, so that most of them wait for
// a slot, while another context keeps hitting.
void test_slot_flood(Env& env) {
  setup(env, 0x14, 3, 90, 0.0, 0.1);
  const int ctx = 2;
  env.latency_of = [](const MemoryRead& read) { return read.walk >= 0 && read.ctx == 2 ? 300 : 20; };
  std::vector<uint32_t> pages;
  for (uint32_t page : env.space(ctx).pages) pages.push_back(page);
  uint32_t resident = env.pick_page(4, true);
  single(env, 4, env.tile_address(resident));

  std::vector<int> ids;
  for (int count = 0; count < 60; count++) {
    int id = env.read(ctx, env.tile_address(pages[count % pages.size()]), count % 5 == 0, true);
    if (id < 0) {
      env.fail("no free ID");
      return;
    }
    ids.push_back(id);
    env.run(1);
  }
  for (int count = 0; count < 3; count++) {
    if (single(env, 4, env.tile_address(resident)) != 1) env.fail("hit of context 4 held up by the queued misses");
  }
  if (!settle(env, ids)) return;
  env.drain(kWait * 4);
}

// A miss of another page taken around the clock in which a slot frees must not take that slot
// ahead of the miss already waiting for one.
void test_slot_order(Env& env) {
  setup(env, 0x08, 1, 40);
  const int ctx = 3;
  uint32_t pages[4] = {};
  env.latency_of = [&](const MemoryRead& read) {
    if (read.walk < 0) return 20;
    uint32_t page = env.walk_reads()[read.log].page;
    if (page == pages[0]) return 100;
    if (page == pages[1]) return 400;
    return 20;
  };
  int cases = 0;
  for (int offset = -8; offset <= 4; offset++) {
    uint32_t loaded = env.pick_page(ctx, true);
    single(env, ctx, env.tile_address(loaded));
    std::vector<uint32_t> chosen;
    while (chosen.size() < 4) {
      uint32_t page = env.pick_page(ctx, true);
      if (page != loaded && std::find(chosen.begin(), chosen.end(), page) == chosen.end()) chosen.push_back(page);
    }
    std::copy(chosen.begin(), chosen.end(), pages);

    // two slots busy, one miss waiting, then a miss of a fourth page near the end of the shorter walk
    size_t first = env.walk_reads().size();
    std::vector<int> ids;
    ids.push_back(env.read(ctx, env.tile_address(pages[0]), false, true));
    ids.push_back(env.read(ctx, env.tile_address(pages[1]), false, true));
    if (!env.wait_until([&] { return !walk_reads_since(env, first, ctx, pages[0]).empty(); }, 200)) {
      env.fail("walk of the first page not started");
      return;
    }
    uint64_t frees = walk_reads_since(env, first, ctx, pages[0]).front().clock + 100;
    env.run(4);
    ids.push_back(env.read(ctx, env.tile_address(pages[2]), false, true));
    env.run(frees + offset - env.now());
    ids.push_back(env.read(ctx, env.tile_address(pages[3]), false, true));
    if (!settle(env, ids)) return;

    std::vector<WalkRead> waiting = walk_reads_since(env, first, ctx, pages[2]);
    std::vector<WalkRead> later = walk_reads_since(env, first, ctx, pages[3]);
    if (waiting.empty() || later.empty()) {
      env.fail(text("offset %d: a miss of a mapped page made no walk read", offset));
      return;
    }
    if (later.front().clock < waiting.front().clock) {
      env.fail(text("offset %d: miss taken at clock %" PRIu64 " walked at %" PRIu64
                    ", ahead of the miss waiting since %" PRIu64 " (walked at %" PRIu64 ")",
                    offset, env.last(ids[3]).taken, later.front().clock, env.last(ids[2]).taken,
                    waiting.front().clock));
    }
    if (!env.drain(kWait)) return;
    env.invalidate(1 << ctx, xlate::kKeep);
    if (!env.drain(kWait)) return;
    cases++;
  }
  env.latency_of = nullptr;
  std::printf("  %d cases\n", cases);
}

// a faulting walk fails each waiter once and reports once, and is not remembered

void fault_case(Env& env, int ctx, xlate::Outcome outcome, int kind) {
  int64_t found = page_with(env, ctx, outcome);
  if (found < 0) {
    env.fail(text("context %d has no page with outcome %d", ctx, outcome));
    return;
  }
  uint32_t page = static_cast<uint32_t>(found);
  for (int round = 0; round < 2; round++) {
    size_t first = env.walk_reads().size();
    int pulses = env.walk_pulses(ctx);
    std::vector<int> ids;
    for (int count = 0; count < 3 - 2 * round; count++) {
      ids.push_back(env.read(ctx, env.tile_address(page), count != 1, true));
      env.run(1);
    }
    if (!settle(env, ids)) return;
    for (int id : ids) {
      if (env.last(id).tile != xlate::kFailed) env.fail(text("ID %d on a page with an invalid entry did not fail", id));
    }
    if (!env.drain(kWait)) return;
    size_t reads = walk_reads_since(env, first, ctx, page).size();
    if (reads == 0) env.fail(text("round %d: no walk read, so the fault was remembered", round));
    if (kind == 0 && reads != 1) env.fail(text("walk to an invalid level-1 entry made %zu reads", reads));
    if (env.walk_pulses(ctx) - pulses != 1) env.fail("walk_valid pulsed other than once for one walk");
    if (reports_of(env, ctx, page, kind) != round + 1) {
      env.fail(text("round %d: %d fault reports of kind %d for the page", round, reports_of(env, ctx, page, kind), kind));
    }
  }
}

void test_fault_level1(Env& env) {
  setup(env, 0xff, 4, 24, 0.6, 0.3);
  quiet_memory(env, 100, 40);
  int cases = 0;
  for (int ctx = 1; ctx < xlate::kContexts && cases < 2; ctx++) {
    if (page_with(env, ctx, xlate::kLevel1Invalid) < 0) continue;
    fault_case(env, ctx, xlate::kLevel1Invalid, 0);
    cases++;
  }
  if (cases < 2) env.fail("fewer than two contexts with an invalid level-1 entry");
}

void test_fault_level2(Env& env) {
  setup(env, 0xff, 4, 24, 0.0, 0.4);
  quiet_memory(env, 100, 40);
  fault_case(env, 1, xlate::kLevel2Invalid, 1);
  fault_case(env, 5, xlate::kLevel2Invalid, 1);
}

// an error answer to either walk read fails the waiters, and the next access walks again

void test_walk_error(Env& env) {
  setup(env, 0x60);
  quiet_memory(env, 80, 40);
  int errors = 0;
  for (int level = 1; level <= 2; level++) {
    const int ctx = 4 + level;
    uint32_t page = env.pick_page(ctx, true);
    if (level == 2) {
      // load the level-1 entry of the region first, so the error hits a level-2 read
      int64_t neighbour = -1;
      for (uint32_t candidate : env.space(ctx).pages) {
        if (candidate != page && (candidate >> 12) == (page >> 12)) neighbour = candidate;
      }
      if (neighbour >= 0) single(env, ctx, env.tile_address(static_cast<uint32_t>(neighbour)));
      if (!env.drain(kWait)) return;
    }
    errors = 1;
    env.error_of = [&errors, ctx, level](const MemoryRead& read) {
      if (read.walk < 0 || read.ctx != ctx || read.level != level || errors == 0) return false;
      errors--;
      return true;
    };
    std::vector<int> ids;
    for (int count = 0; count < 4; count++) {
      ids.push_back(env.read(ctx, env.tile_address(page), count == 0, true));
      env.run(2);
    }
    if (!settle(env, ids)) {
      env.error_of = nullptr;
      return;
    }
    for (int id : ids) {
      if (env.last(id).tile != xlate::kFailed) env.fail(text("ID %d did not fail after an error on its walk read", id));
    }
    if (errors != 0) env.fail("no walk read of the asked level was made");
    if (!env.drain(kWait)) return;
    if (reports_of(env, ctx, page, 2) != 1) env.fail("walk read error not reported once with kind 2");

    size_t first = env.walk_reads().size();
    if (single(env, ctx, env.tile_address(page)) < 1) env.fail("page did not translate after the failed walk");
    if (walk_reads_since(env, first, ctx, page).empty()) env.fail("no new walk after a walk read error");
    env.error_of = nullptr;
    env.drain(kWait);
  }
}

// invalidation while walks are in flight

void test_inval_walk(Env& env) {
  setup(env, 0xc0, 3, 12);
  quiet_memory(env, 150, 100);
  const int ctx = 6;

  // a read translated before the pulse, a walk at level 1 and one of context 7 beside it
  int before = env.read(ctx, env.tile_address(env.pick_page(ctx, true)), false, true);
  if (!settle(env, {before})) return;
  uint32_t page = env.pick_page(ctx, true);
  while (page == (env.last(before).va >> 16)) page = env.pick_page(ctx, true);
  size_t first = env.walk_reads().size();
  std::vector<int> ids;
  for (int count = 0; count < 3; count++) ids.push_back(env.read(ctx, env.tile_address(page), false, true));
  int neighbour = env.read(7, env.tile_address(env.pick_page(7, true)), false, true);
  if (!env.wait_until([&] { return !walk_reads_since(env, first, ctx, page).empty(); }, 1000)) {
    env.fail("no walk read for the waiting misses");
    return;
  }
  env.run(5);
  uint64_t pulse = env.now();
  env.invalidate(1 << ctx, xlate::kFresh);
  ids.push_back(neighbour);
  if (!settle(env, ids)) return;
  if (!env.wait_until([&] { return !env.inval_pending(); }, kWait)) {
    env.fail("no inval_done");
    return;
  }
  if (env.inval_done_clock() < env.last_beat_clock(before)) env.fail("inval_done before the last beat of a read translated before it");
  std::printf("  inval_done %" PRIu64 " clocks after the pulse, %" PRIu64 " after the last beat of the read before it\n",
              env.inval_done_clock() - pulse, env.inval_done_clock() - env.last_beat_clock(before));
  bool again = false;
  for (const WalkRead& read : walk_reads_since(env, first, ctx, page)) again |= read.clock > pulse;
  if (!again) env.fail("entries of a discarded walk did not walk again");
  if (walk_reads_since(env, first, 7).size() != 2) env.fail("a walk of another context was disturbed by the pulse");
  if (!env.drain(kWait)) return;

  // the pulse lands while the level-2 read is out
  page = env.pick_page(ctx, true);
  first = env.walk_reads().size();
  ids.clear();
  for (int count = 0; count < 2; count++) ids.push_back(env.read(ctx, env.tile_address(page), count == 0, true));
  bool level2 = env.wait_until(
      [&] {
        for (const WalkRead& read : walk_reads_since(env, first, ctx, page)) {
          if (read.level == 2) return true;
        }
        return false;
      },
      2000);
  if (!level2) {
    env.fail("no level-2 walk read");
    return;
  }
  pulse = env.now();
  env.invalidate(1 << ctx, xlate::kInPlace);
  if (!settle(env, ids)) return;
  bool level1_again = false;
  for (const WalkRead& read : walk_reads_since(env, first, ctx, page)) level1_again |= read.clock > pulse && read.level == 1;
  if (!level1_again) env.fail("walk after the pulse did not read the level-1 entry again");
  if (!env.drain(kWait)) return;

  // translation switched off under a waiting miss, then on again
  page = env.pick_page(ctx, true);
  first = env.walk_reads().size();
  ids.clear();
  for (int count = 0; count < 2; count++) ids.push_back(env.read(ctx, env.tile_address(page), false, true));
  env.wait_until([&] { return !walk_reads_since(env, first, ctx, page).empty(); }, 1000);
  env.invalidate(1 << ctx, xlate::kKeep, true);
  if (!settle(env, ids)) return;
  if (!env.drain(kWait)) return;
  env.invalidate(1 << ctx, xlate::kNewLevel2, true);
  if (single(env, ctx, env.tile_address(env.pick_page(ctx, true))) < 1) env.fail("no translation after enable");

  // a pulse with nothing in flight
  env.drain(kWait);
  pulse = env.now();
  env.invalidate(0xff, xlate::kKeep);
  env.wait_until([&] { return !env.inval_pending(); }, 200);
  std::printf("  idle invalidation done %" PRIu64 " clocks after its pulse\n", env.inval_done_clock() - pulse);
  if (!env.drain(kWait)) return;

  // unchanged tables: the named context walks again, the other keeps its entries
  uint32_t kept = env.pick_page(7, true);
  uint32_t dropped = env.pick_page(ctx, true);
  single(env, 7, env.tile_address(kept));
  single(env, ctx, env.tile_address(dropped));
  env.invalidate(1 << ctx, xlate::kKeep);
  env.run(1);
  first = env.walk_reads().size();
  if (single(env, 7, env.tile_address(kept)) != 1) env.fail("hit of context 7 lost by an invalidation of context 6");
  if (single(env, ctx, env.tile_address(dropped)) < 1) env.fail("page did not translate after the invalidation");
  if (walk_reads_since(env, first, ctx, dropped).empty()) env.fail("translation from before an invalidation used after it");
  if (!env.drain(kWait)) return;

  // a read translated before the pulse waits in the memory port queue, so inval_done waits for it
  uint32_t resident = env.pick_page(ctx, true);
  single(env, ctx, env.tile_address(resident));
  env.knobs.held = 1 << ctx;
  int queued = env.read(ctx, env.tile_address(resident), false, true);
  if (!env.wait_until([&] { return resolved(env.last(queued)); }, 2000)) {
    env.fail("read did not leave");
    return;
  }
  env.run(3);
  pulse = env.now();
  env.invalidate(1 << ctx, xlate::kFresh);
  env.run(500);
  if (!env.inval_pending()) env.fail("inval_done while a read translated before it waits in the memory port queue");
  env.knobs.held = 0;
  if (!env.wait_until([&] { return !env.inval_pending(); }, 2000)) env.fail("no inval_done after the queue drained");
  std::printf("  invalidation behind a held queue done %" PRIu64 " clocks after the pulse, %" PRIu64
              " after the read's last beat\n",
              env.inval_done_clock() - pulse, env.inval_done_clock() - env.last_beat_clock(queued));
  env.drain(kWait);
}

// A walk read still waiting in the unit for its context's queue when the pulse comes. The walk is
// discarded, and its entries walk the new tables. Rounds differ in the level of the held read, in
// an earlier pulse that discarded a first walk of the page, in one or two pulses while the queue is
// held, and in how long it stays held.
void test_inval_queued(Env& env) {
  setup(env, 0x0c, 2, 100);
  const int ctx = 3;
  quiet_memory(env, 100, 20);
  const xlate::Rewrite rewrites[] = {xlate::kNewLevel2, xlate::kInPlace, xlate::kFresh};
  std::vector<uint32_t> used;
  for (int round = 0; round < 32; round++) {
    int level = 1 + (round & 1);
    bool crowd = (round >> 4) & 1;
    bool discarded_before = (round >> 1) & 1;
    int pulses = 1 + ((round >> 2) & 1);
    int hold = (round >> 3) & 1 ? 600 : 60;
    uint32_t page = env.pick_page(ctx, true);
    while (std::find(used.begin(), used.end(), page) != used.end()) page = env.pick_page(ctx, true);
    used.push_back(page);
    size_t first = env.walk_reads().size();
    std::vector<int> ids;
    ids.push_back(env.read(ctx, env.tile_address(page), false, true));
    ids.push_back(env.read(ctx, env.tile_address(page), true, true));
    if (crowd) {
      uint32_t other = env.pick_page(ctx, true);
      while (std::find(used.begin(), used.end(), other) != used.end()) other = env.pick_page(ctx, true);
      used.push_back(other);
      ids.push_back(env.read(ctx, env.tile_address(other), false, true));
      ids.push_back(env.read(2, env.tile_address(env.pick_page(2, true)), false, true));
      ids.push_back(env.read(2, env.tile_address(env.pick_page(2, true)), false, true));
    }
    if (discarded_before) {
      if (!env.wait_until([&] { return !walk_reads_since(env, first, ctx, page).empty(); }, 1000)) {
        env.fail("no walk read");
        return;
      }
      env.run(20);
      env.invalidate(1 << ctx, xlate::kInPlace);
      env.run(1);
      first = env.walk_reads().size();
      env.wait_until([&] { return !env.inval_pending(); }, 1000);
    }

    // hold the context's queue before the read of this level can leave the unit
    if (level == 1) {
      env.run(1);
      env.knobs.blocked = crowd ? 0x0c : 1 << ctx;
    } else {
      if (!env.wait_until([&] { return !walk_reads_since(env, first, ctx, page).empty(); }, 1000)) {
        env.fail("no walk read");
        return;
      }
      env.run(90);
      env.knobs.blocked = crowd ? 0x0c : 1 << ctx;
      env.run(40);
    }
    if (walk_reads_since(env, first, ctx, page).size() >= static_cast<size_t>(level)) {
      env.fail(text("round %d: the level-%d read left before the queue was held", round, level));
    }
    env.run(30);
    uint64_t pulse = 0;
    for (int count = 0; count < pulses; count++) {
      pulse = env.now();
      env.invalidate(crowd ? 0x0d : 1 << ctx, rewrites[(round + count) % 3]);
      env.wait_until([&] { return !env.inval_pending(); }, 1000);
      env.run(hold / pulses);
    }
    uint64_t released = env.now();
    env.knobs.blocked = 0;
    if (!settle(env, ids) || !env.drain(kWait)) {
      env.fail(text("round %d: level-%d walk read held in the unit across %d pulses, %s", round, level, pulses,
                    discarded_before ? "after a discarded walk" : "first walk"));
      return;
    }
    bool again = false;
    for (const WalkRead& read : walk_reads_since(env, first, ctx, page)) again |= read.clock >= released && read.level == 1;
    if (!again) env.fail(text("round %d: no new walk after the pulse at %" PRIu64, round, pulse));
  }
}

// A pulse a few clocks around the answer of a walk read, of either level. A walk whose answer has
// not been used by the pulse is discarded, and its entries walk the new tables.
void test_inval_answer(Env& env) {
  setup(env, 0x20, 2, 40);
  const int ctx = 5;
  const int latency = 100;
  quiet_memory(env, latency, 20);
  int cases = 0;
  for (int hold = 0; hold <= 4; hold += 2) {
  for (int crowd = 0; crowd < 2; crowd++) {
  for (int level = 1; level <= 2; level++) {
    for (int rewrite = 0; rewrite < 2; rewrite++) {
      for (int offset = -4; offset <= 2; offset++) {
        // every case starts from an empty micro-TLB, so its walk reads the level-1 entry
        env.invalidate(1 << ctx, xlate::kKeep);
        if (!env.drain(kWait)) return;
        uint32_t page = env.pick_page(ctx, true);
        size_t first = env.walk_reads().size();
        std::vector<int> ids;

        // with a crowd, the other slot is busy and two misses wait for a slot, so the entries of a
        // discarded walk wait behind them
        if (crowd) ids.push_back(env.read(ctx, env.tile_address(env.pick_page(ctx, true)), false, true));
        ids.push_back(env.read(ctx, env.tile_address(page), false, true));
        ids.push_back(env.read(ctx, env.tile_address(page), true, true));
        for (int count = 0; count < 2 * crowd; count++) {
          uint32_t other = env.pick_page(ctx, true);
          while (other == page) other = env.pick_page(ctx, true);
          ids.push_back(env.read(ctx, env.tile_address(other), false, true));
        }
        bool issued = env.wait_until(
            [&] {
              for (const WalkRead& read : walk_reads_since(env, first, ctx, page)) {
                if (read.level == level) return true;
              }
              return false;
            },
            1000);
        if (!issued) {
          env.fail(text("no level-%d walk read", level));
          return;
        }

        // The answer is on s_beat latency + 1 clocks after its read was on m_rd. The context's queue
        // is held from the clock before the answer for a few clocks, so the next walk read waits
        // in the unit when the pulse comes.
        uint64_t answer = env.now() - 1 + latency + 1;
        uint64_t hold_end = answer - 1 + static_cast<uint64_t>(hold);
        uint64_t pulse = answer + offset;
        while (env.ok() && (env.now() <= pulse || env.now() < hold_end)) {
          if (env.now() == answer - 1 && hold > 0) env.knobs.blocked = 1 << ctx;
          if (env.now() == hold_end) env.knobs.blocked = 0;
          if (env.now() == pulse) env.invalidate(1 << ctx, rewrite ? xlate::kNewLevel2 : xlate::kKeep);
          env.step();
        }
        env.knobs.blocked = 0;
        if (!settle(env, ids) || !env.drain(kWait)) {
          env.fail(text("case: pulse %d clocks after the level-%d answer, queue held %d clocks from the clock "
                        "before it, tables %s%s",
                        offset, level, hold, rewrite ? "moved" : "kept",
                        crowd ? ", other slot busy and two misses queued" : ""));
          return;
        }
        cases++;
      }
    }
  }
  }
  }
  std::printf("  %d cases\n", cases);
}

// an entry keeps its ID while a discarded walk read under it is out

void test_id_hold(Env& env) {
  setup(env, 0x01, 2, 16);
  const int ctx = 0;
  uint64_t fast_from = UINT64_MAX;
  env.latency_of = [&env, &fast_from](const MemoryRead& read) {
    return read.walk < 0 || env.now() >= fast_from ? 20 : 400;
  };
  int reached = 0;
  for (int round = 0; round < 8; round++) {
    uint32_t page = env.pick_page(ctx, true);
    size_t first = env.walk_reads().size();
    fast_from = UINT64_MAX;
    std::vector<int> ids;
    ids.push_back(env.read(ctx, env.tile_address(page), false, true));
    ids.push_back(env.read(ctx, env.tile_address(page), false, true));
    if (!env.wait_until([&] { return !walk_reads_since(env, first, ctx, page).empty(); }, 1000)) {
      env.fail("no walk read");
      return;
    }
    int starter = walk_reads_since(env, first, ctx, page)[0].id;
    env.run(10);

    // the page becomes unmapped, so a walk after the pulse fails its waiters quickly
    fast_from = env.now();
    env.set_page_valid(ctx, page, false);
    env.invalidate(1 << ctx, xlate::kFresh);
    env.run(round % 4);
    ids.push_back(env.read(ctx, env.tile_address(page), false, true));
    if (!settle(env, ids)) return;
    if (!env.drain(kWait)) return;
    const Entry& entry = env.last(starter);
    uint64_t returned = walk_reads_since(env, first, ctx, page)[0].returned;
    if (entry.tile == xlate::kFailed && entry.finished < returned) reached++;
  }
  std::printf("  %d of 8 rounds failed the walk's first entry before its discarded walk read returned\n", reached);
}

// a context whose queue stays full, or whose walks are slow, holds up no other

void test_cross_context(Env& env) {
  setup(env, 0x0b, 3, 16);
  env.knobs.ids_per_ctx = 8;
  env.knobs.active = 0x0f;
  env.knobs.generate_rate = 0.4;
  env.latency_of = [](const MemoryRead& read) { return read.walk >= 0 && read.ctx == 3 ? 3000 : 40; };
  env.run(500);
  env.knobs.blocked = 1 << 1;
  env.run(4000);

  // with context 1 blocked and context 3 walking, contexts 0 and 2 drain
  env.knobs.generate_rate = 0;
  bool drained = env.wait_until(
      [&] {
        for (int id = 0; id < 24; id++) {
          if (id / 8 != 1 && !env.id_free(id)) return false;
        }
        return true;
      },
      2000);
  if (!drained) env.fail("contexts 0 and 2 stalled beside a blocked context 1 and a slow context 3");

  // a hit of context 0 still takes exactly one clock
  uint32_t page = env.pick_page(0, true);
  single(env, 0, env.tile_address(page));
  int64_t delay = single(env, 0, env.tile_address(page));
  if (delay != 1) env.fail(text("context 0 hit took %" PRId64 " clocks beside a blocked context", delay));

  env.knobs.blocked = 0;
  env.latency_of = nullptr;
  env.drain(kWait * 2);
}

// Two contexts whose queues are ready in alternate clocks have a walk read to pick in every
// clock, and the reads that a walk answer of a third context releases must still leave.
void test_ready_toggle(Env& env) {
  setup(env, 0x0e, 1, 24);
  const int ctx = 3;
  env.latency_of = [](const MemoryRead& read) {
    if (read.walk < 0) return 20;
    return read.ctx == 3 ? 150 : 40;
  };
  uint32_t loaded = env.pick_page(ctx, true);
  uint32_t page = loaded;
  while (page == loaded) page = env.pick_page(ctx, true);
  single(env, ctx, env.tile_address(loaded));

  // six misses of one page wait on its level-2 read
  size_t first = env.walk_reads().size();
  std::vector<int> waiters;
  for (int count = 0; count < 6; count++) {
    waiters.push_back(env.read(ctx, env.tile_address(page), false, true));
    env.run(1);
  }
  auto taken = [&](int id) { return env.last(id).tile != xlate::kNoTile && env.last(id).tile != xlate::kTileQueued; };
  bool started = env.wait_until(
      [&] {
        return !walk_reads_since(env, first, ctx, page).empty() && std::all_of(waiters.begin(), waiters.end(), taken);
      },
      200);
  if (!started) {
    env.fail("misses of context 3 not taken, or its walk not started");
    return;
  }

  // Contexts 1 and 2 then walk, and their queues toggle before the level-1 answers come back,
  // so each level-2 read is picked in every clock its queue is ready and never sent.
  std::vector<int> others = {env.read(1, env.tile_address(env.pick_page(1, true)), false, true),
                             env.read(2, env.tile_address(env.pick_page(2, true)), false, true)};
  bool sent = env.wait_until(
      [&] { return !walk_reads_since(env, first, 1).empty() && !walk_reads_since(env, first, 2).empty(); }, 30);
  if (!sent) {
    env.fail("level-1 reads of contexts 1 and 2 not sent");
    return;
  }
  env.knobs.ready_even = 1 << 1;
  env.knobs.ready_odd = 1 << 2;
  if (!env.wait_until([&] { return walk_reads_since(env, first, ctx, page).front().returned != 0; }, 400)) {
    env.fail("walk of context 3 not answered");
    return;
  }
  uint64_t answer = walk_reads_since(env, first, ctx, page).front().returned;
  if (walk_reads_since(env, first, 1).size() != 1 || walk_reads_since(env, first, 2).size() != 1) {
    env.fail("a level-2 read of context 1 or 2 was sent while its queue toggled");
  }
  if (!env.wait_until([&] { return all_resolved(env, waiters); }, 200)) {
    env.fail(
        text("reads of context 3 released at clock %" PRIu64 " held back by the walks of contexts 1 and 2", answer));
  }
  uint64_t latest = 0;
  for (int id : waiters) latest = std::max(latest, env.last(id).left);
  if (latest > answer) {
    std::printf("  six waiters released within %" PRIu64 " clocks of the level-2 beat\n", latest - answer);
  }
  if (latest > answer + 32) env.fail("waiters released more than 32 clocks after the walk answer");

  env.knobs.ready_even = 0;
  env.knobs.ready_odd = 0;
  if (!settle(env, others)) return;
  env.drain(kWait);
}

// A tile read whose lookup falls in the clock of the pulse must look up the dropped micro-TLB
// again and walk, and the pulse must not wait for it. Each round takes a read of a resident page
// in the clock before the pulse, so its lookup stage is the pulse clock.
void test_inval_stage(Env& env) {
  setup(env, 0x04);
  const int ctx = 2;
  quiet_memory(env, 20, 200);
  uint32_t page = env.pick_page(ctx, true);
  if (single(env, ctx, env.tile_address(page)) < 1) {
    env.fail("walk of a mapped page did not translate");
    return;
  }

  for (int round = 0; round < 4 && env.ok(); round++) {
    if (round > 0 && single(env, ctx, env.tile_address(page)) < 1) {
      env.fail("walk after the pulse did not translate");
      return;
    }
    int id = env.read(ctx, env.tile_address(page), false, true);
    if (id < 0 || !env.wait_until([&] { return env.last(id).tile != xlate::kTileQueued; }, 100)) {
      env.fail("tile read not taken");
      return;
    }
    uint64_t pulse = env.now();
    if (env.last(id).taken + 1 != pulse) {
      env.fail("tile read not taken in the clock before the pulse");
      return;
    }
    size_t first = env.walk_reads().size();
    env.invalidate(1 << ctx, xlate::kKeep);
    if (!settle(env, {id})) return;
    if (!env.wait_until([&] { return !env.inval_pending() && env.id_free(id); }, kWait)) {
      env.fail("invalidation or tile read not finished");
      return;
    }

    const Entry& entry = env.last(id);
    if (entry.tile == xlate::kFailed) {
      env.fail(text("tile read of ID %d failed on a mapped page", id));
      continue;
    }
    if (entry.left <= pulse) {
      env.fail(text("tile read of ID %d in the lookup stage in the pulse clock %" PRIu64
                    " left in clock %" PRIu64 " with the dropped translation, expected a new walk",
                    id, pulse, entry.left));
    }
    if (walk_reads_since(env, first, ctx, page).empty()) {
      env.fail(text("no walk of page %06x after the pulse of clock %" PRIu64, page, pulse));
    }
    if (env.inval_done_clock() > env.last_beat_clock(id)) {
      env.fail(text("inval_done in clock %" PRIu64 " waited for the last beat of ID %d in clock %" PRIu64
                    ", which was in the lookup stage in the pulse clock %" PRIu64,
                    env.inval_done_clock(), id, env.last_beat_clock(id), pulse));
    }
  }
  env.drain(kWait);
}

// reset in mid-walk, then a read in the first clock after it

void test_reset(Env& env) {
  setup(env, 0xf0, 3, 12);
  env.knobs.generate_rate = 0.3;
  env.knobs.latency_low = 60;
  env.knobs.latency_high = 300;
  env.knobs.ready_rate[4] = 0.5;
  env.knobs.inval_rate = 0.003;
  env.knobs.flip_rate = 0.1;
  int first_clock = 0;
  for (int round = 0; round < 6; round++) {
    env.run(200 + env.bench().below(800));
    env.knobs.generate_rate = 0;
    env.reset(1 + static_cast<int>(env.bench().below(4)));
    uint32_t page = env.pick_page(5, true);
    size_t first = env.walk_reads().size();
    uint64_t clock = env.now();
    int id = env.read(5, env.tile_address(page), false, true);

    // the unit takes reads from the second clock after reset, as its ready is registered
    env.step();
    if (env.last(id).tile == xlate::kTileQueued) env.step();
    if (env.last(id).taken != clock && env.last(id).taken != clock + 1) {
      env.fail("read not taken in the first two clocks after reset");
    }
    first_clock += env.last(id).taken == clock;
    env.knobs.generate_rate = 0.3;
    if (!settle(env, {id})) return;
    if (walk_reads_since(env, first, 5, page).empty()) env.fail("translation from before reset used after it");
  }
  std::printf("  %d of 6 reads taken in the first clock after reset, the others in the second\n", first_clock);
  env.drain(kWait);
}

// a miss looked up around the clock in which the walk of its page answers, with the other slot
// of its context idle or busy, and with a mapped or an unmapped page
void test_answer_race(Env& env) {
  setup(env, 0x01, 2, 24, 0.0, 0.3);
  const int ctx = 0;
  const int latency = 100;
  quiet_memory(env, latency, 20);
  int64_t unmapped = page_with(env, ctx, xlate::kLevel2Invalid);
  if (unmapped < 0) {
    env.fail("no unmapped page");
    return;
  }
  int cases = 0;
  for (int busy = 0; busy < 2; busy++) {
    for (int mapped = 0; mapped < 2; mapped++) {
      for (int offset = -3; offset <= 3; offset++) {
        uint32_t page = mapped ? env.pick_page(ctx, true) : static_cast<uint32_t>(unmapped);
        uint32_t other = env.pick_page(ctx, true);
        while (other == page) other = env.pick_page(ctx, true);
        size_t first = env.walk_reads().size();
        std::vector<int> ids;
        if (busy) ids.push_back(env.read(ctx, env.tile_address(other), false, true));
        ids.push_back(env.read(ctx, env.tile_address(page), false, true));

        // the last walk read of the page answers latency + 1 clocks after it is on m_rd
        bool last_read = env.wait_until(
            [&] {
              for (const WalkRead& read : walk_reads_since(env, first, ctx, page)) {
                if (read.level == 2) return true;
              }
              return false;
            },
            2000);
        if (!last_read) {
          env.fail("no level-2 walk read");
          return;
        }
        uint64_t answer = env.now() - 1 + latency + 1;
        env.wait_until([&] { return env.now() + 1 >= answer + offset; }, 2 * latency);
        ids.push_back(env.read(ctx, env.tile_address(page), false, true));
        if (!settle(env, ids)) return;
        if (!env.drain(kWait)) {
          env.fail(text("case: other slot %s, page %s, taken %d clocks after the walk answer", busy ? "busy" : "idle",
                        mapped ? "mapped" : "unmapped", offset - 1));
          return;
        }
        cases++;

        // the page leaves the micro-TLB again, so the next case walks
        env.invalidate(1 << ctx, xlate::kKeep);
        if (!env.drain(kWait)) return;
      }
    }
  }
  std::printf("  %d cases\n", cases);
}

// per-context micro-TLB: eight pages stay while another context walks

void test_tlb(Env& env) {
  setup(env, 0x03, 2, 32);
  quiet_memory(env, 30, 20);
  std::vector<uint32_t> pages;
  while (pages.size() < 8) {
    uint32_t page = env.pick_page(0, true);
    if (std::find(pages.begin(), pages.end(), page) == pages.end()) pages.push_back(page);
  }
  for (uint32_t page : pages) single(env, 0, env.tile_address(page));
  for (uint32_t page : pages) {
    if (single(env, 0, env.tile_address(page)) != 1) env.fail(text("page %06x of eight was not a hit", page));
  }
  for (uint32_t page : env.space(1).pages) single(env, 1, env.tile_address(page));
  size_t first = env.walk_reads().size();
  for (uint32_t page : pages) {
    if (single(env, 0, env.tile_address(page)) != 1) env.fail(text("page %06x evicted by another context", page));
  }
  if (!walk_reads_since(env, first, 0).empty()) env.fail("context 0 walked again after context 1's walks");

  // Eight new pages replace the eight old ones, and then all of them hit. This holds for round
  // robin, least recently used and first in first out replacement.
  std::vector<uint32_t> fresh;
  while (fresh.size() < 8) {
    uint32_t page = env.pick_page(0, true);
    if (std::find(pages.begin(), pages.end(), page) == pages.end() &&
        std::find(fresh.begin(), fresh.end(), page) == fresh.end()) {
      fresh.push_back(page);
    }
  }
  for (uint32_t page : fresh) single(env, 0, env.tile_address(page));
  first = env.walk_reads().size();
  for (uint32_t page : fresh) {
    if (single(env, 0, env.tile_address(page)) != 1) env.fail(text("page %06x of eight replacing ones missed", page));
  }
  if (!walk_reads_since(env, first, 0).empty()) env.fail("eight pages that replaced eight others walked again");
  env.drain(kWait);
}

// random traffic on fixed seeds

struct Mix {
  double generate;
  double ready;
  int depth;
  double issue;
  int latency_low;
  int latency_high;
  double beat;
  double walk_error;
  double data_error;
  double inval;
  double toggle;
  int resets;
  int pages;
  int ids_per_ctx;
  uint64_t clocks;
  double invalid_regions = 0.2;
  double invalid_pages = 0.15;
  double flip = 0.1;
};

void random_run(Env& env, const Mix& mix) {
  setup(env, static_cast<uint8_t>(env.bench().below(256)) | 0x11, 3, mix.pages, mix.invalid_regions,
        mix.invalid_pages);
  env.knobs.generate_rate = mix.generate;
  env.knobs.present_rate = 0.9;
  env.knobs.issue_rate = mix.issue;
  env.knobs.latency_low = mix.latency_low;
  env.knobs.latency_high = mix.latency_high;
  env.knobs.beat_rate = mix.beat;
  env.knobs.walk_error_rate = mix.walk_error;
  env.knobs.data_error_rate = mix.data_error;
  env.knobs.inval_rate = mix.inval;
  env.knobs.enable_toggle_rate = mix.toggle;
  env.knobs.flip_rate = mix.flip;
  env.knobs.ids_per_ctx = mix.ids_per_ctx;
  for (int ctx = 0; ctx < xlate::kContexts; ctx++) {
    env.knobs.ready_rate[ctx] = mix.ready + (1 - mix.ready) * env.bench().below(100) / 100.0;
    env.knobs.queue_depth[ctx] = 1 + static_cast<int>(env.bench().below(mix.depth));
  }
  for (int phase = 0; phase <= mix.resets; phase++) {
    if (!env.run(mix.clocks / (mix.resets + 1))) return;
    if (phase < mix.resets) env.reset(1 + static_cast<int>(env.bench().below(3)));
  }
  env.drain(kWait * 2);
}

// long stalls: each context in turn has its queue held for a while
void test_random_stalls(Env& env) {
  setup(env, 0xff, 3, 10, 0.1, 0.1);
  env.knobs.generate_rate = 0.4;
  env.knobs.ids_per_ctx = 8;
  env.knobs.latency_low = 30;
  env.knobs.latency_high = 200;
  env.knobs.walk_error_rate = 0.02;
  env.knobs.inval_rate = 0.001;
  env.knobs.flip_rate = 0.1;
  for (int round = 0; round < 40; round++) {
    env.knobs.blocked = static_cast<uint8_t>(1u << env.bench().below(8) | 1u << env.bench().below(8));
    env.trace(text("queues of contexts %02x held", env.knobs.blocked));
    if (!env.run(1500 + env.bench().below(1500))) return;
  }
  env.knobs.blocked = 0;
  env.drain(kWait * 2);
}

void test_random_plain(Env& env) { random_run(env, {0.3, 0.7, 8, 0.8, 20, 150, 0.9, 0, 0, 0, 0, 0, 14, 0, 100000}); }
void test_random_errors(Env& env) {
  random_run(env, {0.3, 0.6, 6, 0.7, 20, 200, 0.8, 0.05, 0.02, 0.002, 0, 0, 14, 0, 100000});
}
void test_random_inval(Env& env) {
  random_run(env, {0.5, 0.5, 4, 0.5, 100, 300, 0.8, 0.02, 0.01, 0.004, 0.1, 0, 14, 0, 100000});
}
// opens with the slot order and toggling queue cases, whose faults random traffic rarely shows
void test_random_reset(Env& env) {
  test_slot_order(env);
  if (!env.ok()) return;
  test_ready_toggle(env);
  if (!env.ok()) return;
  random_run(env, {0.4, 0.6, 8, 0.7, 20, 250, 0.9, 0.03, 0.01, 0.002, 0.05, 8, 14, 0, 100000});
}
void test_random_hits(Env& env) {
  random_run(env, {0.6, 0.8, 8, 0.9, 20, 100, 1.0, 0.01, 0.01, 0.0005, 0, 0, 6, 8, 100000, 0, 0.05, 0});
}
void test_random_thrash(Env& env) {
  random_run(env, {0.5, 0.7, 8, 0.8, 50, 300, 0.9, 0.01, 0, 0.001, 0.02, 2, 64, 4, 100000});
}

const NamedTest<Env> kTests[] = {
    {"xlate-pass-hit", 1, test_pass_hit},
    {"xlate-merge", 2, test_merge},
    {"xlate-slots", 3, test_slots},
    {"xlate-slot-queue", 13, test_slot_queue},
    {"xlate-slot-race", 14, test_slot_race},
    {"xlate-slot-flood", 19, test_slot_flood},
    {"xlate-slot-order", 17, test_slot_order},
    {"xlate-fault-level1", 4, test_fault_level1},
    {"xlate-fault-level2", 5, test_fault_level2},
    {"xlate-walk-error", 6, test_walk_error},
    {"xlate-inval-walk", 7, test_inval_walk},
    {"xlate-id-hold", 8, test_id_hold},
    {"xlate-inval-queued", 15, test_inval_queued},
    {"xlate-inval-answer", 16, test_inval_answer},
    {"xlate-inval-stage", 20, test_inval_stage},
    {"xlate-cross-context", 9, test_cross_context},
    {"xlate-ready-toggle", 18, test_ready_toggle},
    {"xlate-reset", 10, test_reset},
    {"xlate-tlb", 11, test_tlb},
    {"xlate-answer-race", 12, test_answer_race},
    {"xlate-random-plain", 21, test_random_plain},
    {"xlate-random-errors", 22, test_random_errors},
    {"xlate-random-inval", 23, test_random_inval},
    {"xlate-random-reset", 24, test_random_reset},
    {"xlate-random-hits", 25, test_random_hits},
    {"xlate-random-thrash", 26, test_random_thrash},
    {"xlate-random-stalls", 27, test_random_stalls},
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  return run_test_list(argc, argv, kTests, [](const Env& env) { env.print_counts(); });
}
