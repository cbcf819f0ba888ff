#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "qos_board.h"
#include "tile_loop.h"
#include "top_tests.h"

namespace top {

namespace {

constexpr uint64_t kMiB = 1024 * 1024;

void top_up(TopEnv& env, const std::vector<int>& ports, TileLoop& loop, size_t depth) {
  for (int k : ports) {
    while (env.port[k].queue.size() < depth) env.issue(k, loop.next(env));
  }
}

void stop_traffic(TopEnv& env) {
  for (auto& client : env.port) client.queue.clear();
}

bool port_idle(const TopEnv& env, int k) { return !env.port[k].busy(); }

// distinct values with their counts, for the log
std::string distribution(const std::vector<uint64_t>& values) {
  std::map<uint64_t, size_t> counts;
  for (uint64_t value : values) counts[value]++;
  std::string text;
  size_t shown = 0;
  for (const auto& entry : counts) {
    if (shown++ == 24) {
      text += ", ...";
      break;
    }
    text += (text.empty() ? "" : ", ") + std::to_string(entry.first) + " (" + std::to_string(entry.second) + ")";
  }
  return text;
}

std::string figure(const char* format, double value) {
  char text[64];
  std::snprintf(text, sizeof text, format, value);
  return text;
}

// a counter read over AXI4-Lite while the caller keeps stepping, low word first
void queue_counter(TopEnv& env, int context, int counter, uint64_t* value, int* pending) {
  (*pending)++;
  env.queue_read(reg::stat(context, counter), true, [value](uint32_t, uint32_t data) { *value = data; });
  env.queue_read(reg::stat(context, counter) + 4, true, [value, pending](uint32_t, uint32_t data) {
    *value |= uint64_t(data & 0xFFFF) << 32;
    (*pending)--;
  });
}

}  // namespace

uint64_t percentile(std::vector<uint64_t> values, double fraction) {
  if (values.empty()) return 0;
  std::sort(values.begin(), values.end());
  size_t rank = static_cast<size_t>(std::ceil(fraction * double(values.size())));
  return values[std::max<size_t>(rank, 1) - 1];
}

// configuration writes queued in order, then waited for
bool configure(TopEnv& env, const std::vector<std::pair<uint32_t, uint32_t>>& writes) {
  for (const auto& write : writes) env.queue_write(write.first, write.second);
  return env.run([&env] { return env.axil.idle(); }, 20000, "configuration");
}

// fairness

bool test_fairness(TopEnv& env, const Options& options, std::string* why) {
  return run_fairness(env, options, why, nullptr);
}

bool run_fairness(TopEnv& env, const Options& options, std::string* why, const SurfacePrepare& prepare) {
  if (!env.start()) return settle(env, why);
  const int contexts = 2;
  const uint32_t weights[contexts] = {1, options.weight};
  const bool floored = options.name.find("-floor") != std::string::npos;
  const uint64_t warm = 5000;
  const uint64_t window = 100000;
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);

  // An L1 holds 32 misses, so the texture ports are shared in proportion to the weights to
  // keep both contexts backlogged at every memory port.
  int light_ports = static_cast<int>(std::lround(double(kPorts) / double(1 + options.weight)));
  std::vector<int> ports[contexts];
  for (int k = 0; k < kPorts; k++) ports[k < light_ports ? 0 : 1].push_back(k);
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (int c = 0; c < contexts; c++) writes.push_back({reg::context(c, reg::kWeight), weights[c]});
  if (floored) writes.push_back({reg::context(0, reg::kFloor), 1});
  if (!configure(env, writes)) return settle(env, why);
  std::vector<TileLoop> loops;
  for (int c = 0; c < contexts; c++) {
    Surface surface = tile_surface(env, 900 + c, c, 512);
    if (prepare && !configure(env, prepare(&surface))) return settle(env, why);
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    loops.emplace_back(surface, 0, uint64_t(512) * kTilesAcross);
  }

  QosBoard board(env);
  board.watch(0);
  uint64_t begin = env.now();
  double outstanding[kSlices] = {};
  while (env.ok() && env.now() - begin < warm + window) {
    if (env.now() - begin == warm) board.open_window();
    for (int c = 0; c < contexts; c++) top_up(env, ports[c], loops[c], 16);
    if (env.now() - begin >= warm) {
      for (int p = 0; p < kSlices; p++) outstanding[p] += env.memories[p]->outstanding_beats();
    }
    env.step();
  }
  board.close_window();
  stop_traffic(env);
  if (!env.drain()) return settle(env, why);

  uint64_t total = 0;
  uint32_t weight_sum = 0;
  for (int c = 0; c < contexts; c++) {
    total += board.window_beats(c);
    weight_sum += weights[c];
  }
  std::printf("window of %llu clocks, %llu beats returned\n", static_cast<unsigned long long>(board.window_clocks()),
              static_cast<unsigned long long>(total));
  for (int p = 0; p < kSlices; p++) {
    uint64_t port_total = board.window_port_beats(p, 0) + board.window_port_beats(p, 1);
    std::printf("port %d: %.3f beats per clock, %.1f beats outstanding on average, context 1 share %.4f\n", p,
                double(port_total) / double(window), outstanding[p] / double(window),
                port_total ? double(board.window_port_beats(p, 1)) / double(port_total) : 0.0);
  }
  std::printf("beats of context 1 between two reads of context 0 at a port (count): %s\n",
              distribution(board.gap_beats()).c_str());
  for (int c = 0; c < contexts; c++) {
    double share = total ? double(board.window_beats(c)) / double(total) : 0.0;
    double target = double(weights[c]) / double(weight_sum);
    double tolerance = 0.05 * target;
    std::printf("context %d weight %u floor %d: %llu beats, share %.4f, target %.4f +/- %.4f\n", c, weights[c],
                (floored && c == 0) ? 1 : 0,
                static_cast<unsigned long long>(board.window_beats(c)), share, target, tolerance);
    expect(std::fabs(share - target) <= tolerance,
           "context " + std::to_string(c) + " received " + figure("%.4f", share) + " of the fill beats, outside " +
               figure("%.4f", target) + " +/- " + figure("%.4f", tolerance),
           why);
  }
  return settle(env, why) && why->empty();
}

// isolation

namespace {

struct IsolationFigures {
  uint64_t quads = 0;
  uint64_t l1_hits = 0;
  uint64_t l1_misses = 0;
  uint64_t l2_hits = 0;
  uint64_t l2_misses = 0;
  uint64_t streamed_bytes = 0;
  uint64_t clocks = 0;
  std::vector<uint64_t> latency;
  std::vector<uint64_t> fresh_latency;

  double hit_rate() const { return l2_hits + l2_misses ? 100.0 * double(l2_hits) / double(l2_hits + l2_misses) : 0.0; }
};

struct IsolationSetup {
  Surface working;
  Surface fresh;
  Surface stream;
  uint32_t beat_cap = 0;
  uint32_t streamer_floor = 0;
  IsolationLoad load;
  // made again after every reset
  std::vector<std::pair<uint32_t, uint32_t>> writes;
};

constexpr int kCompositorPort = 0;
constexpr int kCompositor = 0;
constexpr int kStreamer = 1;
constexpr uint32_t kWorkingTiles = 384;
constexpr int kFreshEvery = 8;
constexpr uint64_t kStreamBytes = 8 * kMiB;

enum IsolationTag { kWarmQuad = 1, kWorkingQuad, kFreshQuad };

bool read_counters(TopEnv& env, uint64_t values[kNumStats]) {
  for (int counter = 0; counter < kNumStats; counter++) {
    if (!env.read_stat(kCompositor, counter, &values[counter])) return false;
  }
  return true;
}

// One run from reset. With the streamer, the compositor's measured phase lasts until the
// streamer has fetched 8 MiB, with another load until that load is done, and with neither
// until the compositor has issued the given quads.
bool isolation_run(TopEnv& env, const IsolationSetup& setup, bool streamer, uint64_t quads,
                   IsolationFigures* figures) {
  if (!env.start()) return false;
  env.set_backpressure(0.9, 0.9);
  env.port[kCompositorPort].valid_rate = 0.08;
  env.set_memory(100, 300, 0.8, 0.9);
  std::vector<std::pair<uint32_t, uint32_t>> writes = {
      {reg::kControl, 1},
      {reg::context(kCompositor, reg::kWayMask), 0x000F},
      {reg::context(kStreamer, reg::kWayMask), 0xFFF0},
      {reg::context(kCompositor, reg::kFloor), 16},
  };
  if (setup.beat_cap) writes.push_back({reg::kBeatCap, setup.beat_cap});
  if (setup.streamer_floor) writes.push_back({reg::context(kStreamer, reg::kFloor), setup.streamer_floor});
  writes.insert(writes.end(), setup.writes.begin(), setup.writes.end());
  if (!configure(env, writes)) return false;
  for (const Surface* surface : {&setup.working, &setup.fresh, &setup.stream}) {
    if (!env.commit(surface->slot, surface->descriptor, true)) return false;
  }

  QosBoard board(env);
  TileLoop working(setup.working, 0, kWorkingTiles);
  TileLoop fresh(setup.fresh, 0, uint64_t(setup.fresh.height / kTexelsPerTile) * kTilesAcross);
  TileLoop stream(setup.stream, 0, kStreamBytes / kTileBytes);
  std::vector<int> stream_ports = {1, 2, 3, 4, 5, 6, 7};

  env.on_answer = [&env, figures](int k, const Pending& pending, const QuadResponse&, uint64_t) {
    if (k != kCompositorPort || pending.tag == kWarmQuad) return;
    uint64_t latency = env.port[k].presented - pending.accepted;
    figures->latency.push_back(latency);
    if (pending.tag == kFreshQuad) figures->fresh_latency.push_back(latency);
  };
  auto keep_streaming = [&] {
    if (streamer) top_up(env, stream_ports, stream, 16);
  };
  auto wait_compositor = [&] {
    return env.run(
        [&] {
          keep_streaming();
          return port_idle(env, kCompositorPort);
        },
        200000, "compositor quads");
  };

  // warm the working set
  for (uint64_t i = 0; i < kWorkingTiles / kLanes; i++) env.issue(kCompositorPort, working.next(env), kWarmQuad);
  if (!wait_compositor()) return false;
  uint64_t before[kNumStats];
  if (!read_counters(env, before)) return false;

  // measured phase
  uint64_t streamed_before = env.counts.fill_beats[kStreamer];
  uint64_t begin = env.now();
  uint64_t issued = 0;
  bool load_done = false;
  while (env.ok()) {
    bool done = streamer     ? (env.counts.fill_beats[kStreamer] - streamed_before) * kBeatBytes >= kStreamBytes
                : setup.load ? load_done
                             : issued >= quads;
    if (done) break;
    if (env.port[kCompositorPort].queue.empty()) {
      bool is_fresh = issued % kFreshEvery == kFreshEvery - 1;
      env.issue(kCompositorPort, is_fresh ? fresh.next(env) : working.next(env), is_fresh ? kFreshQuad : kWorkingQuad);
      issued++;
    }
    keep_streaming();
    if (setup.load) load_done = setup.load();
    env.step();
  }
  if (!wait_compositor()) return false;
  figures->clocks = env.now() - begin;
  figures->streamed_bytes = (env.counts.fill_beats[kStreamer] - streamed_before) * kBeatBytes;
  figures->quads = issued;
  uint64_t after[kNumStats];
  if (!read_counters(env, after)) return false;
  figures->l1_hits = after[kL1Hits] - before[kL1Hits];
  figures->l1_misses = after[kL1Misses] - before[kL1Misses];
  figures->l2_hits = after[kL2Hits] - before[kL2Hits];
  figures->l2_misses = after[kL2Misses] - before[kL2Misses];

  stop_traffic(env);
  bool drained = env.drain();
  env.on_answer = nullptr;
  return drained;
}

void print_isolation(const char* label, const IsolationFigures& figures) {
  std::printf(
      "%s: %llu quads in %llu clocks, context 1 fetched %.2f MiB (%.1f bytes per clock), L1 %llu hits %llu misses, "
      "L2 %llu hits %llu misses (%.2f%%), latency p50 %llu p99 %llu max %llu, fresh quads p99 %llu\n",
      label, static_cast<unsigned long long>(figures.quads), static_cast<unsigned long long>(figures.clocks),
      double(figures.streamed_bytes) / double(kMiB),
      figures.clocks ? double(figures.streamed_bytes) / double(figures.clocks) : 0.0,
      static_cast<unsigned long long>(figures.l1_hits),
      static_cast<unsigned long long>(figures.l1_misses), static_cast<unsigned long long>(figures.l2_hits),
      static_cast<unsigned long long>(figures.l2_misses), figures.hit_rate(),
      static_cast<unsigned long long>(percentile(figures.latency, 0.5)),
      static_cast<unsigned long long>(percentile(figures.latency, 0.99)),
      static_cast<unsigned long long>(percentile(figures.latency, 1.0)),
      static_cast<unsigned long long>(percentile(figures.fresh_latency, 0.99)));
}

}  // namespace

bool compare_isolation(TopEnv& env, const Options& options, const std::string& beside, const IsolationLoad& load,
                       std::string* why, const SurfacePrepare& prepare) {
  IsolationSetup setup;
  setup.working = tile_surface(env, 800, kCompositor, kWorkingTiles / kTilesAcross);
  setup.fresh = tile_surface(env, 801, kCompositor, 64);
  setup.stream = tile_surface(env, 802, kStreamer, kStreamBytes / (kTilesAcross * kTileBytes));
  setup.beat_cap = options.beat_cap;
  // a streamer with a floor of its own must not reach the compositor's part of the beat reserve
  if (options.name.find("-floored-streamer") != std::string::npos) setup.streamer_floor = 1;
  if (prepare) {
    for (Surface* surface : {&setup.working, &setup.fresh, &setup.stream}) {
      auto writes = prepare(surface);
      setup.writes.insert(setup.writes.end(), writes.begin(), writes.end());
    }
  }

  // the shared run first, as it sets the number of quads for the solo run
  IsolationFigures shared;
  IsolationFigures solo;
  setup.load = load;
  if (!isolation_run(env, setup, !load, 0, &shared)) return settle(env, why);
  print_isolation(("with " + beside).c_str(), shared);
  setup.load = nullptr;
  if (!isolation_run(env, setup, false, shared.quads, &solo)) return settle(env, why);
  print_isolation("solo", solo);

  double hit_change = shared.hit_rate() - solo.hit_rate();
  uint64_t solo_p99 = percentile(solo.latency, 0.99);
  uint64_t shared_p99 = percentile(shared.latency, 0.99);
  double latency_change = solo_p99 ? 100.0 * (double(shared_p99) / double(solo_p99) - 1.0) : 0.0;
  std::printf("L2 hit rate %.2f%% with %s against %.2f%% solo, %+.2f points (limit 2), p99 latency %llu clocks "
              "against %llu solo, %+.1f%% (limit 10%%)\n",
              shared.hit_rate(), beside.c_str(), solo.hit_rate(), hit_change,
              static_cast<unsigned long long>(shared_p99), static_cast<unsigned long long>(solo_p99), latency_change);
  expect(std::fabs(hit_change) <= 2.0,
         "L2 hit rate " + figure("%.2f%%", shared.hit_rate()) + " with " + beside + " against " +
             figure("%.2f%%", solo.hit_rate()) + " solo",
         why);
  expect(double(shared_p99) <= 1.10 * double(solo_p99),
         "p99 latency " + std::to_string(shared_p99) + " clocks with " + beside + " against " +
             std::to_string(solo_p99) + " solo (" + figure("%+.1f%%", latency_change) + ")",
         why);
  return settle(env, why) && why->empty();
}

bool test_isolation(TopEnv& env, const Options& options, std::string* why) {
  return compare_isolation(env, options, "the streamer", nullptr, why);
}

// quotas and floors at one slice

bool test_quota(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  const int slice = 0;
  const uint64_t warm = 3000;
  const uint64_t window = 30000;
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);

  // every entry can have its read in flight under the largest cap, so the port shows them all
  if (!configure(env, {{reg::kBeatCap, 512},
                       {reg::context(0, reg::kQuota), 20},
                       {reg::context(0, reg::kFloor), 16},
                       {reg::context(1, reg::kQuota), 40}})) {
    return settle(env, why);
  }
  const std::vector<int> ports[3] = {{0, 1}, {2, 3, 4}, {5, 6, 7}};
  std::vector<TileLoop> loops;
  for (int c = 0; c < 3; c++) {
    Surface surface = tile_surface(env, 920 + c, c, 128);
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    loops.emplace_back(surface, 0, uint64_t(128) * kTilesAcross, slice);
  }

  QosBoard board(env);
  uint64_t begin = env.now();
  uint64_t at_floor = 0;
  double mean[3] = {};
  while (env.ok() && env.now() - begin < warm + window) {
    if (env.now() - begin == warm) board.open_window();
    for (int c = 0; c < 3; c++) top_up(env, ports[c], loops[c], 16);
    if (env.now() - begin >= warm) {
      at_floor += board.in_flight(slice, 0) >= 16;
      for (int c = 0; c < 3; c++) mean[c] += board.in_flight(slice, c);
    }
    env.step();
  }
  board.close_window();
  stop_traffic(env);
  if (!env.drain()) return settle(env, why);

  const char* names[3] = {"quota 20 floor 16", "quota 40", "quota 64 floor 0"};
  for (int c = 0; c < 3; c++) {
    std::printf("context %d (%s): peak %u entries with reads outstanding at slice %d, mean %.1f, %llu reads\n", c,
                names[c], board.peak(slice, c), slice, mean[c] / double(window),
                static_cast<unsigned long long>(board.window_reads(c)));
  }
  std::printf("context 0 held its floor of 16 entries in flight for %.1f%% of the window\n",
              100.0 * double(at_floor) / double(window));
  expect(board.peak(slice, 0) >= 16, "context 0 never had its floor of 16 entries in flight at slice 0", why);
  return settle(env, why) && why->empty();
}

// progress of the lowest weight in the crossbar

bool test_progress_xbar(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start()) return settle(env, why);
  // with the heavy loops spread over every slice, fills of other slices meet at the L1s and the bound
  // is judged in plain clocks with the slice's refusals added
  const bool all_slices = options.name.find("-slices") != std::string::npos;
  const int slice = 0;
  const uint64_t warm = 3000;
  const uint64_t window = 30000;
  const uint32_t weights[3] = {1, 15, 7};
  const uint64_t region = 192;
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);

  // The light context sends single-lane quads that hit in the L2 at one slice, so each
  // response follows one request into that slice. Its port takes every response at once,
  // because a held response would delay the next one. The heavy contexts sweep loops larger
  // than an L1 that stay in the L2 of the same slice. No other slice sends fills, so no fill
  // waits at an L1 for another slice's fill and the slice takes a request every clock.
  std::vector<std::pair<uint32_t, uint32_t>> writes = {{reg::kControl, 1},
                                                       {reg::context(0, reg::kWayMask), 0x00FF},
                                                       {reg::context(1, reg::kWayMask), 0xFF00},
                                                       {reg::context(2, reg::kWayMask), 0xFF00}};
  for (int c = 0; c < 3; c++) writes.push_back({reg::context(c, reg::kWeight), weights[c]});
  if (!configure(env, writes)) return settle(env, why);

  const std::vector<int> light_ports = {0};
  const std::vector<int> heavy_ports[2] = {{1, 2, 3, 4}, {5, 6, 7}};
  env.port[0].valid_rate = 1.0;
  env.port[0].ready_rate = 1.0;
  Surface light = tile_surface(env, 930, 0, 16);
  if (!env.commit(light.slot, light.descriptor, true)) return settle(env, why);
  TileLoop loop(light, 0, region, slice);
  std::vector<TileLoop> sweeps;
  std::vector<std::vector<int>> sweep_ports;
  for (int h = 0; h < 2; h++) {
    Surface surface = tile_surface(env, 931 + h, 1 + h, 6);
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    for (size_t i = 0; i < heavy_ports[h].size(); i++) {
      if (all_slices) {
        sweeps.emplace_back(surface, i * region, region);
      } else {
        sweeps.emplace_back(surface, 0, region, slice);
      }
      sweep_ports.push_back({heavy_ports[h][i]});
    }
  }

  // one pass installs every tile of every loop in the L2
  for (uint64_t quad = 0; quad < region; quad++) env.issue(0, loop.next(env, 1));
  for (size_t i = 0; i < sweeps.size(); i++) {
    for (uint64_t quad = 0; quad < region / kLanes; quad++) env.issue(sweep_ports[i][0], sweeps[i].next(env));
  }
  if (!env.drain()) return settle(env, why);

  QosBoard board(env);
  uint64_t requests[2][3][2] = {};
  int pending = 0;
  auto read_requests = [&](int when) {
    for (int c = 0; c < 3; c++) {
      queue_counter(env, c, kL2Hits, &requests[when][c][0], &pending);
      queue_counter(env, c, kL2Misses, &requests[when][c][1], &pending);
    }
  };
  bool open = false;
  uint64_t previous = 0;
  size_t fewest = SIZE_MAX;
  std::vector<uint64_t> gaps;
  env.on_answer = [&](int k, const Pending&, const QuadResponse&, uint64_t) {
    if (k != 0 || !open) return;
    uint64_t presented = env.port[0].presented;
    if (previous) gaps.push_back(presented - previous);
    previous = presented;
    fewest = std::min(fewest, env.port[0].inflight.size());
  };
  uint64_t begin = env.now();
  while (env.ok()) {
    if (env.now() - begin == warm) {
      board.open_window();
      open = true;
      read_requests(0);
    }
    if (env.now() - begin == warm + window) {
      board.close_window();
      open = false;
      read_requests(1);
    }
    while (env.port[0].queue.size() < 16) env.issue(0, loop.next(env, 1));
    for (size_t i = 0; i < sweeps.size(); i++) top_up(env, sweep_ports[i], sweeps[i], 16);
    env.step();
    if (!open && env.now() - begin > warm + window && pending == 0) break;
  }
  env.on_answer = nullptr;
  stop_traffic(env);
  if (!env.drain()) return settle(env, why);

  // the plain-clock bound: the taken clocks, three clocks of fill wait per taken request when other slices
  // send fills to the same L1s, and sweep steps at the reset SCRUB_RATE of 16 per 256 clocks. No memory
  // read is made in the window, so no install refuses a request.
  const uint64_t scrub_rate = 16;
  uint64_t taken = weights[1] + weights[2] + 1;
  uint64_t fixed = all_slices ? 4 * taken : taken;
  uint64_t bound = fixed;
  for (int pass = 0; pass < 4; pass++) bound = fixed + scrub_rate * ((bound + 255) / 256);
  uint64_t longest = 0;
  double mean = 0;
  for (uint64_t gap : gaps) {
    longest = std::max(longest, gap);
    mean += double(gap);
  }
  mean = gaps.empty() ? 0.0 : mean / double(gaps.size());
  std::printf("gaps in clocks (count): %s\n", distribution(gaps).c_str());
  std::printf("weight 1 against 15 and 7 at slice %d, heavy loops in %s: %zu responses, mean gap %.2f clocks, "
              "longest %llu clocks, bound %llu clocks, at least %zu quads outstanding\n",
              slice, all_slices ? "every slice" : "that slice", gaps.size() + 1, mean, static_cast<unsigned long long>(longest),
              static_cast<unsigned long long>(bound), fewest);
  auto sent = [&requests](int c) {
    return double(requests[1][c][0] + requests[1][c][1] - requests[0][c][0] - requests[0][c][1]);
  };
  if (sent(0) > 0) {
    std::printf("per light request at slice %d: %.2f clocks, %.2f requests of weight 15, %.2f of weight 7, "
                "%.0f light requests for %zu responses\n",
                slice, double(window) / sent(0), sent(1) / sent(0), sent(2) / sent(0), sent(0),
                gaps.size() + 1);
  }
  std::printf("memory reads in the window: light context %llu, heavy contexts %llu\n",
              static_cast<unsigned long long>(board.window_reads(0)),
              static_cast<unsigned long long>(board.window_reads(1) + board.window_reads(2)));
  expect(board.window_reads(0) == 0, "the light context missed the L2, so its gaps include memory reads", why);
  expect(gaps.size() >= 100, "too few responses of the light context to measure", why);
  expect(longest <= bound,
         "the light context waited " + std::to_string(longest) + " clocks between two responses, above " +
             std::to_string(bound),
         why);
  return settle(env, why) && why->empty();
}

// progress of the lowest weight at the memory ports

bool test_progress_memory(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  const uint64_t warm = 5000;
  const uint64_t window = 60000;
  const int contexts = 4;
  const uint32_t weights[contexts] = {1, 15, 7, 3};
  const uint32_t floors[contexts] = {8, 24, 16, 12};
  const uint32_t quotas[contexts] = {16, 24, 16, 12};
  const std::vector<int> ports[contexts] = {{0}, {1, 2, 3}, {4, 5}, {6, 7}};
  env.set_backpressure(0.9, 0.9);
  env.set_memory(100, 300, 0.8, 0.9);

  // A small cap keeps every heavy context backlogged at every port for a whole turn, and
  // floors equal to the entries each one can use keep the MSHR files from deciding the order.
  std::vector<std::pair<uint32_t, uint32_t>> writes = {{reg::kBeatCap, 32}};
  for (int c = 0; c < contexts; c++) {
    writes.push_back({reg::context(c, reg::kWeight), weights[c]});
    writes.push_back({reg::context(c, reg::kFloor), floors[c]});
  }
  for (int c = 0; c < contexts; c++) writes.push_back({reg::context(c, reg::kQuota), quotas[c]});
  if (!configure(env, writes)) return settle(env, why);
  std::vector<TileLoop> loops;
  for (int c = 0; c < contexts; c++) {
    Surface surface = tile_surface(env, 940 + c, c, 64);
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    loops.emplace_back(surface, 0, uint64_t(64) * kTilesAcross);
  }

  QosBoard board(env);
  board.watch(0);
  uint64_t begin = env.now();
  while (env.ok() && env.now() - begin < warm + window) {
    if (env.now() - begin == warm) board.open_window();
    for (int c = 0; c < contexts; c++) top_up(env, ports[c], loops[c], 16);
    env.step();
  }
  board.close_window();
  stop_traffic(env);
  if (!env.drain()) return settle(env, why);

  uint64_t bound = 0;
  for (int c = 1; c < contexts; c++) bound += 8 * weights[c] + 7;
  uint64_t longest = 0;
  for (int p = 0; p < kSlices; p++) {
    std::printf("port %d: longest wait %llu beats of other reads\n", p,
                static_cast<unsigned long long>(board.longest_gap_beats(p)));
    longest = std::max(longest, board.longest_gap_beats(p));
  }
  const auto& gaps = board.gap_beats();
  double mean = 0;
  for (uint64_t gap : gaps) mean += double(gap);
  mean = gaps.empty() ? 0.0 : mean / double(gaps.size());
  std::printf("weight 1 against 15, 7 and 3: %zu gaps, mean %.1f beats, longest %llu beats, bound %llu beats\n",
              gaps.size(), mean, static_cast<unsigned long long>(longest), static_cast<unsigned long long>(bound));
  for (int c = 0; c < contexts; c++) {
    std::printf("context %d weight %u: %llu beats in the window\n", c, weights[c],
                static_cast<unsigned long long>(board.window_beats(c)));
  }
  expect(gaps.size() >= 40, "too few reads of the light context to measure", why);
  expect(longest <= bound,
         "the light context waited for " + std::to_string(longest) + " beats of other reads at a port, above " +
             std::to_string(bound),
         why);
  return settle(env, why) && why->empty();
}

}  // namespace top
