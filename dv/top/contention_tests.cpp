#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "qos_board.h"
#include "tile_loop.h"
#include "top_tests.h"

namespace top {

namespace {

bool read_all_stats(TopEnv& env, uint64_t values[kNumContexts][kNumStats]) {
  for (int c = 0; c < kNumContexts; c++) {
    for (int counter = 0; counter < kNumStats; counter++) {
      if (!env.read_stat(c, counter, &values[c][counter])) return false;
    }
  }
  return true;
}

const char* const kCounterNames[kNumStats] = {"L1_HITS",      "L1_MISSES",   "L2_HITS",     "L2_MISSES",
                                              "FILL_BYTES",   "STALL_CYCLES", "XLATE_WALKS", "XLATE_FAULTS"};

std::string count_text(uint64_t value) { return std::to_string(static_cast<unsigned long long>(value)); }

std::string beats_text(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f", value);
  return text;
}

// Memory reads seen at the ports while it lives, with the first offer, issue and last beat
// of each. The hooks of the memory models are chained and restored.
class ReadLog {
 public:
  struct Read {
    int slice = 0;
    int context = -1;
    uint64_t addr = 0;
    uint32_t beats = 0;
    uint64_t offered = 0;
    uint64_t issued = 0;
    uint64_t last = 0;
  };

  explicit ReadLog(TopEnv& env) : env_(env) {
    for (int p = 0; p < kSlices; p++) {
      AxiMemory& model = *env_.memories[p];
      saved_issue_.push_back(model.on_issue);
      saved_beat_.push_back(model.on_beat);
      auto previous_issue = model.on_issue;
      auto previous_beat = model.on_beat;
      model.on_issue = [this, p, previous_issue](const AxiReadRecord& record) {
        if (previous_issue) previous_issue(record);
        Read read;
        read.slice = p;
        read.context = env_.context_of(record.addr);
        read.addr = record.addr;
        read.beats = record.beats;
        read.offered = record.offered;
        read.issued = record.issued;
        open_[p][record.serial] = reads_.size();
        reads_.push_back(read);
      };
      model.on_beat = [this, p, previous_beat](const AxiReadRecord& record, uint32_t index) {
        if (previous_beat) previous_beat(record, index);
        if (index + 1 < record.beats) return;
        auto found = open_[p].find(record.serial);
        if (found == open_[p].end()) return;
        reads_[found->second].last = env_.now();
        open_[p].erase(found);
      };
    }
  }

  ~ReadLog() {
    for (int p = 0; p < kSlices; p++) {
      env_.memories[p]->on_issue = saved_issue_[p];
      env_.memories[p]->on_beat = saved_beat_[p];
    }
  }

  const std::vector<Read>& reads() const { return reads_; }

 private:
  TopEnv& env_;
  std::vector<std::function<void(const AxiReadRecord&)>> saved_issue_;
  std::vector<std::function<void(const AxiReadRecord&, uint32_t)>> saved_beat_;
  std::map<uint64_t, size_t> open_[kSlices];
  std::vector<Read> reads_;
};

}  // namespace

// head-of-line blocking within a texture port

bool test_head_of_line(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  const int blocked = 4;
  const int resident = 5;
  const int second = 6;
  const int mixed_port = 0;
  const int clean_port = 1;
  const int second_port = 2;
  const int blocked_slice = 0;
  const uint64_t settle_clocks = 1000;
  const uint64_t window = 12000;
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);
  env.port[clean_port].valid_rate = 1.0;
  env.port[clean_port].ready_rate = 1.0;

  // A working set three times an L1 stays in the L2 under its own ways, so every lane of it
  // is an L2 hit whatever the fresh tiles of the other contexts evict.
  if (!configure(env, {{reg::kControl, 1},
                       {uint32_t(reg::context(blocked, reg::kWayMask)), 0x000F},
                       {uint32_t(reg::context(second, reg::kWayMask)), 0x000F},
                       {uint32_t(reg::context(resident, reg::kWayMask)), 0xFFF0}})) {
    return settle(env, why);
  }
  Surface working = tile_surface(env, 701, resident, 3);
  Surface fresh_open = tile_surface(env, 700, blocked, 64);
  Surface fresh_blocked = tile_surface(env, 702, blocked, 16);
  Surface fresh_both = tile_surface(env, 703, blocked, 16);
  Surface fresh_second = tile_surface(env, 704, second, 16);
  for (const Surface* surface : {&working, &fresh_open, &fresh_blocked, &fresh_both, &fresh_second}) {
    if (!env.commit(surface->slot, surface->descriptor, true)) return settle(env, why);
  }
  TileLoop warm(working, 0, 384);
  for (int pass = 0; pass < 4; pass++) {
    for (size_t i = 0; i < warm.tiles() / kLanes; i++) env.issue(4 + pass, warm.next(env));
  }
  if (!env.drain()) return settle(env, why);

  struct Phase {
    const char* label;
    uint32_t quota;
    const Surface* fresh;
    const Surface* second_fresh;
    uint64_t clean_quads = 0;
    uint64_t reads[2] = {};
    uint64_t overlapped = 0;
    uint64_t mixed_resident = 0;
    double mixed_resident_latency = 0;
    uint64_t mixed_resident_worst = 0;
    uint64_t clean_worst = 0;
    uint64_t stalls[3] = {};
  };
  Phase phases[3] = {{"quota 64", 64, &fresh_open, nullptr},
                     {"quota 1", 1, &fresh_blocked, nullptr},
                     {"two contexts at quota 1", 1, &fresh_both, &fresh_second}};

  TileLoop clean_walk(working, 0, 384);
  TileLoop mixed_walk(working, 192, 192);
  TileLoop second_walk(working, 96, 192);
  QosBoard board(env);
  ReadLog log(env);
  for (Phase& phase : phases) {
    if (!configure(env, {{uint32_t(reg::context(blocked, reg::kQuota)), phase.quota},
                         {uint32_t(reg::context(second, reg::kQuota)), phase.quota}})) {
      return settle(env, why);
    }
    auto fresh_walk = [&](const Surface* surface) {
      const Surface& chosen = surface ? *surface : *phase.fresh;
      return TileLoop(chosen, 0, uint64_t(chosen.height / kTexelsPerTile) * kTilesAcross, blocked_slice);
    };
    TileLoop fresh = fresh_walk(phase.fresh);
    TileLoop fresh_other = fresh_walk(phase.second_fresh);
    uint64_t before[kNumContexts][kNumStats];
    if (!read_all_stats(env, before)) return settle(env, why);

    // ports 0 and 2 alternate a fresh tile of a blocked context with a quad of the resident set
    bool measuring = false;
    uint64_t fresh_used = 0;
    uint64_t other_used = 0;
    env.on_answer = [&](int k, const Pending& pending, const QuadResponse&, uint64_t) {
      if (!measuring) return;
      uint64_t latency = env.port[k].presented - pending.accepted;
      if (k == clean_port) {
        phase.clean_quads++;
        phase.clean_worst = std::max(phase.clean_worst, latency);
      } else if (k == mixed_port && pending.quad.slot == working.slot) {
        phase.mixed_resident++;
        phase.mixed_resident_latency += double(latency);
        phase.mixed_resident_worst = std::max(phase.mixed_resident_worst, latency);
      }
    };
    uint64_t begin = env.now();
    size_t first_read = log.reads().size();
    while (env.ok() && env.now() - begin < settle_clocks + window) {
      measuring = env.now() - begin >= settle_clocks;
      while (env.port[mixed_port].queue.size() < 8 && fresh_used < fresh.tiles()) {
        env.issue(mixed_port, fresh.next(env, 1));
        env.issue(mixed_port, mixed_walk.next(env));
        fresh_used++;
      }
      while (phase.second_fresh && env.port[second_port].queue.size() < 8 && other_used < fresh_other.tiles()) {
        env.issue(second_port, fresh_other.next(env, 1));
        env.issue(second_port, second_walk.next(env));
        other_used++;
      }
      while (env.port[clean_port].queue.size() < 16) env.issue(clean_port, clean_walk.next(env));
      env.step();
    }
    measuring = false;
    uint64_t end = env.now();
    for (auto& client : env.port) client.queue.clear();
    if (!env.drain()) return settle(env, why);
    env.on_answer = nullptr;

    // reads of the blocked contexts in the phase, and those of the second one issued while
    // a read of the first was outstanding
    std::vector<const ReadLog::Read*> of_blocked;
    for (size_t i = first_read; i < log.reads().size(); i++) {
      const ReadLog::Read& read = log.reads()[i];
      if (read.issued >= end) continue;
      if (read.context == blocked) phase.reads[0]++;
      if (read.context == second) phase.reads[1]++;
      if (read.context == blocked) of_blocked.push_back(&read);
    }
    for (size_t i = first_read; i < log.reads().size(); i++) {
      const ReadLog::Read& read = log.reads()[i];
      if (read.context != second || read.issued >= end) continue;
      for (const ReadLog::Read* other : of_blocked) {
        if (other->issued < read.issued && other->last >= read.issued) {
          phase.overlapped++;
          break;
        }
      }
    }

    uint64_t after[kNumContexts][kNumStats];
    if (!read_all_stats(env, after)) return settle(env, why);
    const int counted[3] = {blocked, second, resident};
    for (int i = 0; i < 3; i++) {
      phase.stalls[i] = after[counted[i]][kStallCycles] - before[counted[i]][kStallCycles];
    }
    std::printf("%s: port %d took %llu quads in %llu clocks, worst latency %llu; reads of contexts %d and %d: %llu "
                "and %llu, %llu of the second issued while a read of the first was outstanding; port %d answered %llu "
                "quads of the resident set, mean latency %.1f, worst %llu; STALL_CYCLES of contexts %d, %d and %d: "
                "%llu, %llu and %llu\n",
                phase.label, clean_port, (unsigned long long)phase.clean_quads, (unsigned long long)window,
                (unsigned long long)phase.clean_worst, blocked, second, (unsigned long long)phase.reads[0],
                (unsigned long long)phase.reads[1], (unsigned long long)phase.overlapped, mixed_port,
                (unsigned long long)phase.mixed_resident,
                phase.mixed_resident ? phase.mixed_resident_latency / double(phase.mixed_resident) : 0.0,
                (unsigned long long)phase.mixed_resident_worst, blocked, second, resident,
                (unsigned long long)phase.stalls[0], (unsigned long long)phase.stalls[1],
                (unsigned long long)phase.stalls[2]);
    expect(fresh_used < fresh.tiles() && other_used < fresh_other.tiles(),
           std::string(phase.label) + ": the fresh tiles ran out", why);
    expect(phase.stalls[2] == 0, std::string(phase.label) + ": the resident context counted stall cycles", why);
    expect(double(phase.clean_quads) >= 0.9 * double(phases[0].clean_quads),
           std::string(phase.label) + ": port 1 took " + count_text(phase.clean_quads) + " quads, against " +
               count_text(phases[0].clean_quads) + " while no context was blocked",
           why);
  }

  const Phase& open = phases[0];
  const Phase& closed = phases[1];
  const Phase& both = phases[2];
  std::printf("contexts %d and %d held at most %u and %u entries with reads outstanding at slice %d\n", blocked,
              second, board.peak(blocked_slice, blocked), board.peak(blocked_slice, second), blocked_slice);
  expect(open.stalls[0] == 0, "context 4 counted stall cycles with 32 entries at most in use", why);
  expect(closed.stalls[0] > 0, "context 4 at QUOTA 1 was never counted as blocked", why);
  expect(closed.reads[0] >= 10, "context 4 made fewer than 10 reads at QUOTA 1", why);
  expect(both.stalls[0] > 0 && both.stalls[1] > 0, "contexts 4 and 6 at QUOTA 1 were not both counted as blocked",
         why);
  expect(both.reads[0] >= 10 && both.reads[1] >= 10, "contexts 4 and 6 did not both make 10 reads at QUOTA 1", why);
  expect(2 * both.overlapped >= both.reads[1],
         "context 6 made " + count_text(both.overlapped) + " of its " + count_text(both.reads[1]) +
             " reads while context 4 had one outstanding, so one blocked context waited for the other",
         why);
  return settle(env, why) && why->empty();
}

// statistics against counts taken at the ports

bool test_stats_exact(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.8, 0.7);

  // eight tiles per surface, and one surface per L1, so no L1 or L2 line is ever evicted
  Surface a = env.make_surface(610, 2, 64, 8, 2);
  Surface b = env.make_surface(611, 0, 128, 16, 6);
  Descriptor disabled = a.descriptor;
  disabled.enable = false;
  for (const Surface* surface : {&a, &b}) {
    if (!env.commit(surface->slot, surface->descriptor, true)) return settle(env, why);
  }
  if (!env.commit(612, disabled, true)) return settle(env, why);

  std::map<uint64_t, int> tile_reads;
  ReadLog log(env);
  uint64_t totals[kNumContexts][kNumStats] = {};
  uint64_t beats_before[kNumContexts] = {};

  struct Expected {
    uint64_t sectors = 0;
    uint64_t l1_misses = 0;
    std::set<uint64_t> tiles;
  };
  auto run_phase = [&](const std::vector<std::pair<int, const Surface*>>& plan, int quads, bool first,
                       const std::string& label) {
    Expected expected[kNumContexts];
    std::set<uint64_t> seen[kPorts];
    for (const auto& item : plan) {
      int k = item.first;
      const Surface& surface = *item.second;
      for (int i = 0; i < quads; i++) {
        Quad quad = env.chance(0.5) ? env.bilinear(surface, env.below(surface.width), env.below(surface.height))
                                    : env.scattered(surface);
        if (k == 0 && i % 15 == 0) quad.slot = 612;
        env.issue(k, quad);
        if (quad.slot == 612) continue;
        std::set<uint64_t> distinct;
        for (int lane = 0; lane < kLanes; lane++) {
          if (!((quad.lane_valid >> lane) & 1)) continue;
          Location where = locate(surface.descriptor, quad.x[lane], quad.y[lane]);
          distinct.insert(where.sector);
          seen[k].insert(where.sector);
          expected[surface.descriptor.context].tiles.insert(where.tile);
        }
        expected[surface.descriptor.context].sectors += distinct.size();
      }
    }
    for (const auto& item : plan) {
      expected[item.second->descriptor.context].l1_misses += seen[item.first].size();
      seen[item.first].clear();
    }
    size_t reads_before = log.reads().size();
    if (!env.drain()) return false;

    uint64_t counters[kNumContexts][kNumStats];
    if (!read_all_stats(env, counters)) return false;
    for (size_t i = reads_before; i < log.reads().size(); i++) tile_reads[log.reads()[i].addr]++;
    for (int c = 0; c < kNumContexts; c++) {
      uint64_t delta[kNumStats];
      for (int counter = 0; counter < kNumStats; counter++) {
        delta[counter] = counters[c][counter] - totals[c][counter];
        totals[c][counter] = counters[c][counter];
      }
      uint64_t beats = env.counts.fill_beats[c] - beats_before[c];
      beats_before[c] = env.counts.fill_beats[c];
      const Expected& want = expected[c];
      uint64_t tiles = first ? want.tiles.size() : 0;
      uint64_t l1_hits = want.sectors - want.l1_misses;
      uint64_t l2_misses_floor = tiles;
      std::string where = label + " context " + std::to_string(c) + ": ";
      if (want.sectors) {
        std::printf("%sL1 %llu hits %llu misses (expected %llu and %llu), L2 %llu hits %llu misses, %llu fill "
                    "bytes, %llu tiles read\n",
                    where.c_str(), (unsigned long long)delta[kL1Hits], (unsigned long long)delta[kL1Misses],
                    (unsigned long long)l1_hits, (unsigned long long)want.l1_misses,
                    (unsigned long long)delta[kL2Hits], (unsigned long long)delta[kL2Misses],
                    (unsigned long long)delta[kFillBytes], (unsigned long long)tiles);
      }
      auto check = [&](int counter, uint64_t value) {
        expect(delta[counter] == value,
               where + kCounterNames[counter] + " " + count_text(delta[counter]) + ", expected " + count_text(value),
               why);
      };
      check(kL1Hits, l1_hits);
      check(kL1Misses, want.l1_misses);
      check(kFillBytes, 32 * beats);
      check(kFillBytes, uint64_t(kTileBytes) * tiles);
      check(kStallCycles, 0);
      check(kXlateWalks, 0);
      check(kXlateFaults, 0);
      expect(delta[kL2Hits] + delta[kL2Misses] == delta[kL1Misses],
             where + "L2_HITS + L2_MISSES differ from L1_MISSES", why);
      expect(delta[kL2Misses] >= l2_misses_floor,
             where + "L2_MISSES " + count_text(delta[kL2Misses]) + " below the " + count_text(tiles) +
                 " tiles read",
             why);
      if (!first) check(kL2Misses, 0);
    }
    return env.ok();
  };

  // four L1s fetch both surfaces, so every tile read is shared by two L1s
  if (!run_phase({{0, &a}, {1, &a}, {2, &b}, {3, &b}}, 150, true, "first fetch")) return settle(env, why);
  for (const auto& entry : tile_reads) {
    expect(entry.second == 1, "tile " + hex(entry.first) + " read " + std::to_string(entry.second) +
                                  " times, the L1 misses of one tile and version merge into one read",
           why);
  }
  // four other L1s read the same tiles, which must all hit in the L2
  if (!run_phase({{4, &a}, {5, &a}, {6, &b}, {7, &b}}, 100, false, "from the L2")) return settle(env, why);

  // context 3 at QUOTA 1 with single-lane quads on fresh tiles of one slice
  const int limited = 3;
  const int slice = 1;
  const uint64_t slack = 32;
  const int count = 24;
  if (!configure(env, {{uint32_t(reg::context(limited, reg::kQuota)), 1}})) return settle(env, why);
  env.set_memory(200, 200, 1.0, 1.0);
  env.set_backpressure(1.0, 1.0);
  Surface serial = tile_surface(env, 613, limited, 8);
  if (!env.commit(serial.slot, serial.descriptor, true)) return settle(env, why);
  TileLoop walk(serial, 0, count, slice);
  uint64_t first_accepted = UINT64_MAX;
  uint64_t last_accepted = 0;
  uint64_t last_answered = 0;
  env.on_answer = [&](int, const Pending& pending, const QuadResponse&, uint64_t clock) {
    first_accepted = std::min(first_accepted, pending.accepted);
    last_accepted = std::max(last_accepted, pending.accepted);
    last_answered = std::max(last_answered, clock);
  };
  size_t reads_before = log.reads().size();
  for (int i = 0; i < count; i++) env.issue(0, walk.next(env, 1));
  if (!env.drain()) return settle(env, why);
  env.on_answer = nullptr;

  std::vector<ReadLog::Read> reads;
  for (size_t i = reads_before; i < log.reads().size(); i++) {
    if (log.reads()[i].context == limited) reads.push_back(log.reads()[i]);
  }
  std::sort(reads.begin(), reads.end(),
            [](const ReadLog::Read& x, const ReadLog::Read& y) { return x.issued < y.issued; });
  expect(reads.size() == size_t(count), "context 3 made " + std::to_string(reads.size()) + " reads for " +
                                            std::to_string(count) + " fresh tiles",
         why);

  // Each read after the first has a request of the context waiting for the one entry from
  // at most slack clocks after the later of the last acceptance and the previous issue
  // until the previous read's last beat. These intervals do not overlap.
  uint64_t least = 0;
  for (size_t i = 1; i < reads.size(); i++) {
    expect(reads[i].issued > reads[i - 1].last,
           "context 3 at QUOTA 1 had two reads outstanding at slice 1 (" + hex(reads[i - 1].addr) + " and " +
               hex(reads[i].addr) + ")",
           why);
    uint64_t waiting = std::max(last_accepted, reads[i - 1].issued) + slack;
    if (reads[i - 1].last > waiting) least += reads[i - 1].last - waiting;
  }
  uint64_t ceiling = last_answered - first_accepted + 1;
  uint64_t counters[kNumContexts][kNumStats];
  if (!read_all_stats(env, counters)) return settle(env, why);
  uint64_t stalls = counters[limited][kStallCycles] - totals[limited][kStallCycles];
  std::printf("context 3 at QUOTA 1: STALL_CYCLES %llu, at least %llu and at most %llu\n", (unsigned long long)stalls,
              (unsigned long long)least, (unsigned long long)ceiling);
  expect(stalls >= least && stalls <= ceiling,
         "STALL_CYCLES of context 3 is " + count_text(stalls) + ", outside " + count_text(least) + " to " +
             count_text(ceiling),
         why);
  const uint64_t serial_expected[kFillBytes + 1] = {0, uint64_t(count), 0, uint64_t(count),
                                                    uint64_t(count) * kTileBytes};
  for (int counter = 0; counter <= kFillBytes; counter++) {
    uint64_t value = counters[limited][counter] - totals[limited][counter];
    expect(value == serial_expected[counter], "context 3: " + std::string(kCounterNames[counter]) + " " +
                                                  count_text(value) + ", expected " +
                                                  count_text(serial_expected[counter]),
           why);
  }
  for (int c = 0; c < kNumContexts; c++) {
    if (c == limited) continue;
    for (int counter = 0; counter < kNumStats; counter++) {
      expect(counters[c][counter] == totals[c][counter],
             "context " + std::to_string(c) + " " + kCounterNames[counter] + " moved without traffic", why);
    }
  }
  return settle(env, why) && why->empty();
}

// weights, token buckets and BEAT_CAP rewritten under saturated traffic

bool test_qos_rewrite(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  const uint64_t warm = 5000;
  const uint64_t window = 60000;
  const int contexts = 4;
  const uint32_t floors[contexts] = {8, 24, 16, 12};
  const uint32_t quotas[contexts] = {16, 24, 16, 12};
  const std::vector<int> ports[contexts] = {{0}, {1, 2, 3}, {4, 5}, {6, 7}};
  // Caps up to 80 keep every part of the beat reserve below 8 beats, so no raw read is a
  // reserve pick and every beat of another context counts in the round.
  const uint32_t caps[] = {8, 16, 24, 32, 48, 64, 80};
  const uint64_t config_delay = 8;
  const double bucket_slack = 16;
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);

  struct Setting {
    uint64_t clock;
    uint32_t weight;
    uint32_t rate;
    uint32_t depth;
  };
  std::vector<Setting> history[contexts];
  const uint32_t start_weights[contexts] = {1, 15, 7, 3};
  std::vector<std::pair<uint32_t, uint32_t>> writes = {{reg::kBeatCap, 32}};
  for (int c = 0; c < contexts; c++) {
    writes.push_back({reg::context(c, reg::kWeight), start_weights[c]});
    writes.push_back({reg::context(c, reg::kFloor), floors[c]});
  }
  for (int c = 0; c < contexts; c++) writes.push_back({reg::context(c, reg::kQuota), quotas[c]});
  if (!configure(env, writes)) return settle(env, why);
  for (int c = 0; c < contexts; c++) history[c].push_back({0, start_weights[c], 256, 1024});

  std::vector<TileLoop> walks;
  for (int c = 0; c < contexts; c++) {
    Surface surface = tile_surface(env, 950 + c, c, 64);
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    walks.emplace_back(surface, 0, uint64_t(64) * kTilesAcross);
  }

  env.on_b = [&](const AxilOp& op, uint64_t clock) {
    for (int c = 1; c < contexts; c++) {
      Setting next = history[c].back();
      next.clock = clock;
      if (op.addr == reg::context(c, reg::kWeight)) {
        next.weight = op.data & 0xF;
      } else if (op.addr == reg::context(c, reg::kTbRate)) {
        next.rate = op.data & 0x1FF;
      } else if (op.addr == reg::context(c, reg::kTbDepth)) {
        next.depth = op.data & 0xFFFF;
      } else {
        continue;
      }
      history[c].push_back(next);
    }
  };

  // gaps of context 0: beats of other reads issued between two of its reads at a port
  struct Gap {
    int port;
    uint64_t from;
    uint64_t to;
    uint64_t beats;
    uint64_t by_context[contexts];
  };
  std::vector<Gap> gaps;
  bool open = false;
  bool seen[kSlices] = {};
  uint64_t since[kSlices] = {};
  uint64_t since_by[kSlices][contexts] = {};
  uint64_t last_offer[kSlices] = {};
  std::vector<std::pair<uint64_t, uint32_t>> offers[kSlices][contexts];
  QosBoard board(env);
  std::vector<std::function<void(const AxiReadRecord&)>> saved;
  for (int p = 0; p < kSlices; p++) {
    auto previous = env.memories[p]->on_issue;
    saved.push_back(previous);
    env.memories[p]->on_issue = [&, p, previous](const AxiReadRecord& read) {
      if (previous) previous(read);
      int context = env.context_of(read.addr);
      if (!open || context < 0 || context >= contexts) return;
      offers[p][context].push_back({read.offered, read.beats});
      if (context != 0) {
        since[p] += read.beats;
        since_by[p][context] += read.beats;
        return;
      }
      if (seen[p]) {
        Gap gap = {p, last_offer[p], read.offered, since[p], {}};
        for (int c = 0; c < contexts; c++) gap.by_context[c] = since_by[p][c];
        gaps.push_back(gap);
      }
      seen[p] = true;
      since[p] = 0;
      for (int c = 0; c < contexts; c++) since_by[p][c] = 0;
      last_offer[p] = read.offered;
    };
  }

  uint64_t begin = env.now();
  uint64_t next_write = begin + warm;
  int rewrites[3] = {};
  while (env.ok() && env.now() - begin < warm + window) {
    if (env.now() - begin == warm) {
      open = true;
      board.open_window();
    }
    for (int c = 0; c < contexts; c++) {
      for (int k : ports[c]) {
        while (env.port[k].queue.size() < 16) env.issue(k, walks[c].next(env));
      }
    }
    if (env.now() >= next_write && env.axil.idle() && env.now() - begin < warm + window - 2000) {
      int context = 1 + static_cast<int>(env.below(contexts - 1));
      uint32_t pick = env.below(3);
      if (pick == 0) {
        env.queue_write(reg::context(context, reg::kWeight), 1 + env.below(15));
      } else if (pick == 1) {
        env.queue_write(reg::context(context, reg::kTbRate), 2 + env.below(63));
        env.queue_write(reg::context(context, reg::kTbDepth), 8 + env.below(249));
      } else {
        env.queue_write(reg::kBeatCap, caps[env.below(sizeof caps / sizeof caps[0])]);
      }
      rewrites[pick]++;
      next_write = env.now() + 300 + env.below(600);
    }
    env.step();
  }
  open = false;
  board.close_window();
  uint64_t end = env.now();
  for (int p = 0; p < kSlices; p++) env.memories[p]->on_issue = saved[p];
  env.on_b = nullptr;
  for (auto& client : env.port) client.queue.clear();
  if (!env.drain()) return settle(env, why);

  // The largest weight each context may have had in a gap. A write takes effect at most
  // config_delay clocks after its B response, so the setting before it counts until then.
  auto largest_weight = [&](int c, uint64_t from, uint64_t to) {
    uint32_t largest = 0;
    const auto& list = history[c];
    for (size_t i = 0; i < list.size(); i++) {
      uint64_t start = list[i].clock;
      uint64_t stop = i + 1 < list.size() ? list[i + 1].clock + config_delay : UINT64_MAX;
      if (start <= to && stop >= from) largest = std::max(largest, list[i].weight);
    }
    return largest;
  };
  uint64_t worst = 0;
  uint64_t worst_bound = 0;
  size_t over = 0;
  for (const Gap& gap : gaps) {
    uint64_t bound = 0;
    std::string shares;
    for (int c = 1; c < contexts; c++) {
      uint32_t weight = largest_weight(c, gap.from, gap.to);
      bound += 8 * weight + 7;
      shares += " context " + std::to_string(c) + " " + count_text(gap.by_context[c]) + " beats at weight " +
                std::to_string(weight) + ";";
    }
    if (gap.beats > bound) {
      std::printf("port %d, clocks %llu to %llu: %llu beats, bound %llu:%s\n", gap.port, (unsigned long long)gap.from,
                  (unsigned long long)gap.to, (unsigned long long)gap.beats, (unsigned long long)bound,
                  shares.c_str());
    }
    if (gap.beats > bound && over++ == 0) {
      expect(false, "context 0 waited for " + count_text(gap.beats) + " beats of other reads at port " +
                        std::to_string(gap.port) + " between clocks " + count_text(gap.from) + " and " +
                        count_text(gap.to) + ", above " + count_text(bound),
             why);
    }
    if (gap.beats >= worst) {
      worst = gap.beats;
      worst_bound = bound;
    }
  }

  // each port's reads of a context against an upper bound of its token bucket, with the
  // larger of the old and new setting in force until config_delay clocks after a write
  double lowest = 1e9;
  for (int c = 1; c < contexts; c++) {
    const auto& list = history[c];
    for (int p = 0; p < kSlices; p++) {
      const auto& issued = offers[p][c];
      double level = 1024;
      size_t next = 0;
      for (uint64_t clock = begin + warm; clock <= end && next < issued.size(); clock++) {
        uint32_t rate = 0;
        uint32_t depth = 0;
        for (size_t i = 0; i < list.size(); i++) {
          uint64_t stop = i + 1 < list.size() ? list[i + 1].clock + config_delay : UINT64_MAX;
          if (list[i].clock <= clock && stop >= clock) {
            rate = std::max(rate, list[i].rate);
            depth = std::max(depth, list[i].depth);
          }
        }
        if (level < double(depth)) level = std::min(double(depth), level + double(rate) / 256.0);
        while (next < issued.size() && issued[next].first <= clock) level -= issued[next++].second;
        lowest = std::min(lowest, level);
        if (level < -bucket_slack) {
          expect(false, "context " + std::to_string(c) + " took " + beats_text(-level) +
                            " beats more than its token bucket allows at port " + std::to_string(p) +
                            " by clock " + count_text(clock),
                 why);
          break;
        }
      }
    }
  }

  std::printf("%d weight, %d token bucket and %d BEAT_CAP writes under traffic\n", rewrites[0], rewrites[1],
              rewrites[2]);
  std::printf("%zu gaps of context 0, %zu above their bound, longest %llu beats against a bound of %llu\n",
              gaps.size(), over, (unsigned long long)worst, (unsigned long long)worst_bound);
  std::printf("lowest level of the token bucket bound %.1f beats\n", lowest);
  for (int c = 0; c < contexts; c++) {
    std::printf("context %d: %llu beats in the window\n", c, (unsigned long long)board.window_beats(c));
  }
  expect(gaps.size() >= 40, "too few reads of context 0 to measure", why);
  return settle(env, why) && why->empty();
}

// quota lowered and raised under load

bool test_quota_rewrite(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  const int streamer = 2;
  const int slice = 0;
  // reads leave the port at once with the largest cap and ARREADY high, so an entry
  // allocated before a write has its read issued well within this many clocks
  const uint64_t issue_allowance = 64;
  const uint64_t config_delay = 8;
  env.set_backpressure(0.95, 0.95);
  env.set_memory(100, 300, 1.0, 0.9);
  if (!configure(env, {{reg::kBeatCap, 512}})) return settle(env, why);
  Surface surface = tile_surface(env, 960, streamer, 128);
  if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
  TileLoop walk(surface, 0, uint64_t(128) * kTilesAcross, slice);

  // entries of the streamer with reads outstanding at the slice, by ID, with their issue clock
  std::map<uint32_t, std::pair<uint64_t, int>> entries;
  uint32_t in_flight = 0;
  uint32_t peak_after = 0;
  auto previous_issue = env.memories[slice]->on_issue;
  auto previous_beat = env.memories[slice]->on_beat;
  uint64_t write_clock = 0;
  uint32_t quota_before = 64;
  uint32_t quota_after = 64;
  bool judging = false;
  std::string label;
  env.memories[slice]->on_issue = [&](const AxiReadRecord& read) {
    if (previous_issue) previous_issue(read);
    if (env.context_of(read.addr) != streamer) return;
    auto found = entries.find(read.id);
    if (found != entries.end()) {
      found->second.second++;
      return;
    }
    entries[read.id] = {env.now(), 1};
    in_flight++;
    uint32_t limit = std::max(quota_before, quota_after);
    if (in_flight > limit) {
      env.fail(label + ": " + std::to_string(in_flight) + " entries of the streamer with reads outstanding, above " +
               std::to_string(limit));
    }
    if (!judging) return;

    // entries issued by the settle clock may predate the write, later ones obey the new quota
    uint64_t settled = write_clock + config_delay + issue_allowance;
    uint32_t old_entries = 0;
    for (const auto& entry : entries) old_entries += entry.second.first <= settled;
    if (env.now() > settled) peak_after = std::max(peak_after, in_flight);
    if (env.now() > settled && in_flight > std::max(quota_after, old_entries)) {
      env.fail(label + ": " + std::to_string(in_flight) + " entries of the streamer with reads outstanding, " +
               std::to_string(old_entries) + " of them from before the write, above QUOTA " +
               std::to_string(quota_after));
    }
  };
  env.memories[slice]->on_beat = [&](const AxiReadRecord& read, uint32_t index) {
    if (previous_beat) previous_beat(read, index);
    if (index + 1 < read.beats) return;
    auto found = entries.find(read.id);
    if (found == entries.end()) return;
    if (--found->second.second == 0) {
      entries.erase(found);
      in_flight--;
    }
  };

  auto traffic = [&] {
    for (int k = 0; k < kPorts; k++) {
      while (env.port[k].queue.size() < 16) env.issue(k, walk.next(env));
    }
  };
  auto run_for = [&](uint64_t clocks) {
    uint64_t until = env.now() + clocks;
    while (env.ok() && env.now() < until) {
      traffic();
      env.step();
    }
    return env.ok();
  };

  // The streamer fills the slice, then its quota is lowered and raised while it stays backlogged.
  if (!run_for(4000)) return settle(env, why);
  std::printf("streamer holds %u entries with reads outstanding at slice %d before the first write\n", in_flight,
              slice);
  const uint32_t steps[] = {8, 3, 40, 1, 64, 12};
  for (uint32_t quota : steps) {
    label = "QUOTA " + std::to_string(quota_after) + " to " + std::to_string(quota);
    quota_before = quota_after;
    quota_after = quota;
    uint32_t at_write = in_flight;
    bool done = false;
    judging = false;
    env.queue_write(reg::context(streamer, reg::kQuota), quota, 0xF, true,
                    [&done](uint32_t, uint32_t) { done = true; });
    env.on_b = [&](const AxilOp& op, uint64_t clock) {
      if (op.addr == reg::context(streamer, reg::kQuota)) {
        write_clock = clock;
        judging = true;
      }
    };
    while (env.ok() && !done) {
      traffic();
      env.step();
    }
    env.on_b = nullptr;
    peak_after = 0;
    if (!run_for(5000)) return settle(env, why);
    std::printf("%s: %u entries in flight at the write, at most %u from %llu clocks after it, %u at the end\n",
                label.c_str(), at_write, peak_after, (unsigned long long)(config_delay + issue_allowance),
                in_flight);
    quota_before = quota_after;
    expect(peak_after > 0, label + ": the streamer made no read after the write", why);
  }
  for (auto& client : env.port) client.queue.clear();
  if (!env.drain()) return settle(env, why);
  env.memories[slice]->on_issue = previous_issue;
  env.memories[slice]->on_beat = previous_beat;
  return settle(env, why) && why->empty();
}

// partition mode changed while misses of another context wait for their data

bool test_partition_burst(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  const int compositor = 0;
  const int streamer = 1;
  const std::vector<int> stream_ports = {1, 2, 3, 4, 5, 6, 7};
  const int cycles = 12;
  const uint64_t held_clocks = 1500;
  const uint64_t released_clocks = 3000;
  const uint64_t config_delay = 8;
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);
  if (!configure(env, {{reg::kBeatCap, 512},
                       {reg::kControl, 1},
                       {uint32_t(reg::context(compositor, reg::kWayMask)), 0x000F},
                       {uint32_t(reg::context(streamer, reg::kWayMask)), 0xFFF0}})) {
    return settle(env, why);
  }
  Surface working = tile_surface(env, 40, compositor, 1);
  Surface streamed = tile_surface(env, 41, streamer, 192);
  Surface control = tile_surface(env, 42, compositor, 1);
  for (const Surface* surface : {&working, &streamed, &control}) {
    if (!env.commit(surface->slot, surface->descriptor, true)) return settle(env, why);
  }
  TileLoop stream(streamed, 0, uint64_t(192) * kTilesAcross);

  // both lines of every working tile are installed in ways 0 to 3
  TileLoop first_read(working, 0, kTilesAcross);
  for (int i = 0; i < int(kTilesAcross) / kLanes; i++) env.issue(0, first_read.next(env));
  if (!env.drain()) return settle(env, why);

  auto run_stream = [&](uint64_t clocks, const std::function<void()>& each_clock) {
    uint64_t until = env.now() + clocks;
    while (env.ok() && env.now() < until) {
      for (int k : stream_ports) {
        while (env.port[k].queue.size() < 8) env.issue(k, stream.next(env));
      }
      if (each_clock) each_clock();
      env.step();
    }
    for (int k : stream_ports) env.port[k].queue.clear();
    return env.ok();
  };
  auto working_misses = [&](const Surface& surface, int port, uint64_t* misses) {
    uint64_t before = 0;
    uint64_t after = 0;
    if (!env.read_stat(compositor, kL2Misses, &before)) return false;
    TileLoop again(surface, 0, kTilesAcross);
    for (int i = 0; i < int(kTilesAcross); i++) env.issue(port, again.next(env));
    if (!env.drain()) return false;
    if (!env.read_stat(compositor, kL2Misses, &after)) return false;
    *misses = after - before;
    return true;
  };

  // The streamer may allocate in ways 0 to 3 under the old setting and not under the new.
  // Its misses are taken and their reads issued under the old setting, the write lands
  // while more are taken, and the data returns from 9 clocks after the B response, so
  // every install of those entries is an allocation under the new setting.
  for (int cycle = 0; cycle < cycles && env.ok(); cycle++) {
    bool stereo = cycle % 2;
    uint32_t old_setting = stereo ? (2u | uint32_t(compositor) << 4 | uint32_t(streamer) << 8) : 0u;
    uint32_t new_setting = stereo ? (2u | 2u << 4 | 3u << 8) : 1u;
    if (!configure(env, {{reg::kControl, old_setting}})) return settle(env, why);
    env.set_memory(100, 300, 0.8, 0.0);
    if (!run_stream(held_clocks, nullptr)) return settle(env, why);

    uint64_t outstanding = 0;
    for (auto& model : env.memories) outstanding += model->outstanding_beats();
    uint64_t release = UINT64_MAX;
    env.on_b = [&](const AxilOp& op, uint64_t clock) {
      if (op.addr == reg::kControl) release = clock + config_delay + 1;
    };
    env.queue_write(reg::kControl, new_setting);
    bool released = false;
    auto each_clock = [&] {
      if (!released && env.now() >= release) {
        env.set_memory(100, 300, 0.8, 0.9);
        released = true;
      }
    };
    if (!run_stream(released_clocks, each_clock)) return settle(env, why);
    env.on_b = nullptr;
    expect(released, "the mode write was not answered within the cycle", why);
    if (!env.drain()) return settle(env, why);
    if (cycle == 0 || cycle == cycles - 1) {
      std::printf("cycle %d: %llu beats held at the write of CONTROL %s to %s\n", cycle,
                  (unsigned long long)outstanding, hex(old_setting).c_str(), hex(new_setting).c_str());
    }
  }

  uint64_t lost = 0;
  if (!working_misses(working, 1, &lost)) return settle(env, why);
  std::printf("working set after %d mode changes over held misses: %llu L2 misses\n", cycles,
              (unsigned long long)lost);
  expect(lost == 0, std::to_string(lost) + " lines of the compositor were evicted by installs that followed a mode "
                    "change by more than 8 clocks",
         why);

  // Tiles read once in the compositor's ways and then streamed over in shared mode must lose
  // some lines, or the check above could not see a wrong setting. The working set itself has
  // just been read again, which protects it under RRIP, so a second set is used.
  TileLoop control_read(control, 0, kTilesAcross);
  for (int i = 0; i < int(kTilesAcross) / kLanes; i++) env.issue(3, control_read.next(env));
  if (!env.drain()) return settle(env, why);
  if (!configure(env, {{reg::kControl, 0}})) return settle(env, why);
  if (!run_stream(16000, nullptr)) return settle(env, why);
  if (!env.drain()) return settle(env, why);
  uint64_t shared_lost = 0;
  if (!working_misses(control, 2, &shared_lost)) return settle(env, why);
  std::printf("second working set after streaming in shared mode: %llu L2 misses\n",
              (unsigned long long)shared_lost);
  expect(shared_lost > 0, "streaming in shared mode evicted no line of the compositor, so the check cannot see a "
                          "wrong setting",
         why);
  return settle(env, why) && why->empty();
}

// crossbar progress of the lowest weight while the other weights are rewritten

bool test_xbar_rewrite(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  const int slice = 0;
  const uint64_t warm = 3000;
  const uint64_t window = 30000;
  const uint64_t region = 192;
  const uint64_t config_delay = 8;
  // a weight reaches the crossbar's grants some clocks before they show as responses at the port
  const uint64_t pipeline = 64;
  const uint64_t scrub_rate = 16;
  const uint32_t start_weights[3] = {1, 15, 7};
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);

  // The settings of progress-xbar: every lane of every context falls in slice 0 and stays in
  // the L2, so each response of port 0 follows one request of context 0 into that slice.
  std::vector<std::pair<uint32_t, uint32_t>> writes = {{reg::kControl, 1},
                                                       {reg::context(0, reg::kWayMask), 0x00FF},
                                                       {reg::context(1, reg::kWayMask), 0xFF00},
                                                       {reg::context(2, reg::kWayMask), 0xFF00}};
  for (int c = 0; c < 3; c++) writes.push_back({reg::context(c, reg::kWeight), start_weights[c]});
  if (!configure(env, writes)) return settle(env, why);
  env.port[0].valid_rate = 1.0;
  env.port[0].ready_rate = 1.0;
  Surface light = tile_surface(env, 970, 0, 16);
  if (!env.commit(light.slot, light.descriptor, true)) return settle(env, why);
  TileLoop loop(light, 0, region, slice);
  const std::vector<int> heavy_ports[2] = {{1, 2, 3, 4}, {5, 6, 7}};
  std::vector<TileLoop> sweeps;
  std::vector<int> sweep_ports;
  for (int h = 0; h < 2; h++) {
    Surface surface = tile_surface(env, 971 + h, 1 + h, 6);
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    for (int k : heavy_ports[h]) {
      sweeps.emplace_back(surface, 0, region, slice);
      sweep_ports.push_back(k);
    }
  }
  for (uint64_t quad = 0; quad < region; quad++) env.issue(0, loop.next(env, 1));
  for (size_t i = 0; i < sweeps.size(); i++) {
    for (uint64_t quad = 0; quad < region / kLanes; quad++) env.issue(sweep_ports[i], sweeps[i].next(env));
  }
  if (!env.drain()) return settle(env, why);

  struct Setting {
    uint64_t clock;
    uint32_t weight;
  };
  std::vector<Setting> history[3];
  for (int c = 0; c < 3; c++) history[c].push_back({0, start_weights[c]});
  env.on_b = [&](const AxilOp& op, uint64_t clock) {
    for (int c = 1; c < 3; c++) {
      if (op.addr == reg::context(c, reg::kWeight)) history[c].push_back({clock, op.data & 0xF});
    }
  };

  QosBoard board(env);
  bool open = false;
  uint64_t previous = 0;
  std::vector<std::pair<uint64_t, uint64_t>> gaps;
  env.on_answer = [&](int k, const Pending&, const QuadResponse&, uint64_t) {
    if (k != 0 || !open) return;
    uint64_t presented = env.port[0].presented;
    if (previous) gaps.push_back({previous, presented});
    previous = presented;
  };
  uint64_t begin = env.now();
  uint64_t next_write = begin + warm;
  int rewrites = 0;
  while (env.ok() && env.now() - begin < warm + window) {
    if (env.now() - begin == warm) {
      board.open_window();
      open = true;
    }
    while (env.port[0].queue.size() < 16) env.issue(0, loop.next(env, 1));
    for (size_t i = 0; i < sweeps.size(); i++) {
      while (env.port[sweep_ports[i]].queue.size() < 16) env.issue(sweep_ports[i], sweeps[i].next(env));
    }
    if (env.now() >= next_write && env.axil.idle() && env.now() - begin < warm + window - 1000) {
      env.queue_write(reg::context(1 + static_cast<int>(env.below(2)), reg::kWeight), 1 + env.below(15));
      rewrites++;
      next_write = env.now() + 300 + env.below(600);
    }
    env.step();
  }
  open = false;
  board.close_window();
  env.on_answer = nullptr;
  env.on_b = nullptr;
  for (auto& client : env.port) client.queue.clear();
  if (!env.drain()) return settle(env, why);

  // Each gap is judged against the plain-clock bound of progress-xbar with the largest weight
  // that each other context had from pipeline clocks before the gap to its end.
  auto largest_weight = [&](int c, uint64_t from, uint64_t to) {
    uint32_t largest = 0;
    const auto& list = history[c];
    for (size_t i = 0; i < list.size(); i++) {
      uint64_t stop = i + 1 < list.size() ? list[i + 1].clock + config_delay : UINT64_MAX;
      if (list[i].clock <= to && stop >= from) largest = std::max(largest, list[i].weight);
    }
    return largest;
  };
  uint64_t longest = 0;
  uint64_t longest_bound = 0;
  size_t over = 0;
  for (const auto& gap : gaps) {
    uint64_t from = gap.first > pipeline ? gap.first - pipeline : 0;
    uint64_t fixed = largest_weight(1, from, gap.second) + largest_weight(2, from, gap.second) + 1;
    uint64_t bound = fixed;
    for (int pass = 0; pass < 4; pass++) bound = fixed + scrub_rate * ((bound + 255) / 256);
    uint64_t length = gap.second - gap.first;
    if (length > bound && over++ == 0) {
      expect(false, "the light context waited " + count_text(length) + " clocks between responses at clocks " +
                        count_text(gap.first) + " and " + count_text(gap.second) + ", above " + count_text(bound),
             why);
    }
    if (length >= longest) {
      longest = length;
      longest_bound = bound;
    }
  }
  std::printf("%d weight writes under traffic, %zu gaps, %zu above their bound, longest %llu clocks against a "
              "bound of %llu\n",
              rewrites, gaps.size(), over, (unsigned long long)longest, (unsigned long long)longest_bound);
  expect(board.window_reads(0) == 0, "the light context missed the L2, so its gaps include memory reads", why);
  expect(gaps.size() >= 100, "too few responses of the light context to measure", why);
  return settle(env, why) && why->empty();
}

}  // namespace top
