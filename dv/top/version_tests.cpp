#include <algorithm>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "top_tests.h"

namespace top {

namespace {

constexpr uint64_t kPassBound = 5128;
constexpr uint32_t kFullRate = 256;
constexpr uint32_t kResetRate = 16;
// Setups run at the lowest rate, so no pass completes and the versions they leave behind
// stay in the interval. A held write sweeps at full rate whatever the setting.
constexpr uint32_t kSlowRate = 1;
constexpr uint32_t kTexelsPerTile = 8;

uint32_t version_after(uint32_t version, int steps) { return (version + 256 + steps) & 0xFF; }

// The versions a slot has held and when. The scrubber's interval runs upwards from its
// oldest version o to the current one, wrapping. No pass completes in less than one pass
// time at the set rate, so the version current one pass time ago, or at the last release
// of a held write if that is later, is certainly no older than o. The first commit after
// reset sets o, so the history starts there and never at a version the slot did not hold.
class VersionHistory {
 public:

  void commit(uint32_t version, uint64_t clock, bool held) {
    if (held) released_ = clock;
    spans_.push_back({version, clock});
  }

  bool must_alias(uint32_t version, uint64_t now, uint32_t rate) const {
    if (spans_.empty()) return false;
    uint32_t current = spans_.back().version;
    if (version == current) return false;
    uint64_t pass = (kSweepSteps / rate - 1) * 256;
    uint64_t horizon = std::max(released_, now > pass ? now - pass : 0);
    uint32_t oldest = spans_.front().version;
    for (const auto& span : spans_) {
      if (span.start <= horizon) oldest = span.version;
    }
    return ((version - oldest) & 0xFF) <= ((current - oldest) & 0xFF);
  }

 private:
  struct Span {
    uint32_t version;
    uint64_t start;
  };
  std::vector<Span> spans_;
  uint64_t released_ = 0;
};

// quads of a slot accepted or still waiting to be offered
bool slot_busy(const TopEnv& env, uint32_t slot) {
  for (const auto& client : env.port) {
    if (client.offering && client.offer.quad.slot == slot) return true;
    for (const auto& request : client.queue) {
      if (request.quad.slot == slot) return true;
    }
    for (const auto& pending : client.inflight) {
      if (pending.quad.slot == slot) return true;
    }
  }
  return false;
}

bool wait_slot_idle(TopEnv& env, uint32_t slot, const std::function<void()>& each_clock) {
  uint64_t begin = env.now();
  while (env.ok() && slot_busy(env, slot)) {
    if (env.now() - begin > 100000) {
      env.fail("quads of slot " + std::to_string(slot) + " still outstanding after 100000 clocks");
      return false;
    }
    if (each_clock) each_clock();
    env.step();
  }
  return env.ok();
}

Quad mixed_quad(TopEnv& env, const Surface& surface) {
  if (env.chance(0.6)) return env.bilinear(surface, env.below(surface.width), env.below(surface.height));
  return env.scattered(surface);
}

}  // namespace

// every sector of a surface of 32-bit texels, four lanes per quad
void read_all(TopEnv& env, const Surface& surface, int port) {
  std::vector<std::pair<uint32_t, uint32_t>> sectors;
  for (uint32_t y = 0; y < surface.height; y += 4) {
    for (uint32_t x = 0; x < surface.width; x += 4) sectors.push_back({x, y});
  }
  for (size_t first = 0; first < sectors.size(); first += kLanes) {
    Quad quad;
    quad.slot = surface.slot;
    for (int lane = 0; lane < kLanes && first + lane < sectors.size(); lane++) {
      quad.lane_valid |= 1 << lane;
      quad.x[lane] = static_cast<uint16_t>(sectors[first + lane].first + env.below(4));
      quad.y[lane] = static_cast<uint16_t>(sectors[first + lane].second + env.below(4));
    }
    env.issue(port, quad);
  }
}

namespace {

// one lane per tile on consecutive tiles; the first two passes read line 0 and line 1 of
// every tile, so each lane of a surface larger than an L1 is a fresh line
class Stream {
 public:
  explicit Stream(const Surface& surface) : surface_(surface) {
    tiles_across_ = surface.width / kTexelsPerTile;
    tiles_ = tiles_across_ * (surface.height / kTexelsPerTile);
  }

  Quad next(TopEnv& env) {
    Quad quad;
    quad.slot = surface_.slot;
    quad.lane_valid = 0xF;
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t index = static_cast<uint32_t>(position_ % tiles_);
      uint32_t pass = static_cast<uint32_t>(position_ / tiles_);
      position_++;
      uint32_t line = pass & 1;
      uint32_t half = (pass >> 1) & 1;
      quad.x[lane] = static_cast<uint16_t>((index % tiles_across_) * kTexelsPerTile + half * 4 + env.below(4));
      quad.y[lane] = static_cast<uint16_t>((index / tiles_across_) * kTexelsPerTile + line * 4 + env.below(4));
    }
    return quad;
  }

 private:
  Surface surface_;
  uint32_t tiles_across_ = 1;
  uint32_t tiles_ = 1;
  uint64_t position_ = 0;
};

void top_up(TopEnv& env, const std::vector<int>& ports, const std::function<Quad()>& make, size_t depth) {
  for (int k : ports) {
    while (env.port[k].queue.size() < depth) env.issue(k, make());
  }
}

// Timing of one VERSION write: its W transfer, the first clock of its B response, whether
// STATUS.COMMIT_HELD read 1 in between, and the clocks until every quad accepted before the
// W transfer was answered. A quad is answered only after its misses have returned, so the
// last figure bounds the return time of the misses outstanding when the write was held.
struct Hold {
  uint64_t w_clock = 0;
  uint64_t b_clock = 0;
  bool flagged = false;
  uint64_t returned = 0;
  int unanswered_ports = 0;

  uint64_t clocks() const { return b_clock - w_clock; }
  uint64_t allowance() const { return kHoldBound + returned + kHoldSlack; }
};

bool timed_commit(TopEnv& env, uint32_t slot, const Descriptor& descriptor, Hold* hold,
                  const std::function<void()>& each_clock, uint64_t limit = 60000) {
  uint32_t address = reg::slot(static_cast<int>(slot), kWordVersion);
  env.queue_commit(slot, descriptor);

  // shared with callbacks that may fire after this function returns
  struct State {
    bool b_seen = false;
    uint64_t b_clock = 0;
    bool polling = false;
    bool flagged = false;
  };
  auto state = std::make_shared<State>();
  auto previous = env.on_b;
  env.on_b = [state, previous, address](const AxilOp& op, uint64_t clock) {
    if (previous) previous(op, clock);
    if (op.write && op.addr == address && !state->b_seen) {
      state->b_seen = true;
      state->b_clock = clock;
    }
  };

  *hold = Hold();
  bool w_seen = false;
  uint64_t marks[kPorts] = {};
  bool open[kPorts] = {};
  uint64_t begin = env.now();
  while (env.ok()) {
    if (state->b_seen && !env.axil.write_busy && env.axil.writes.empty()) break;
    if (env.now() - begin > limit) {
      env.fail("version write of slot " + std::to_string(slot) + " not answered within " + std::to_string(limit) +
               " clocks");
      break;
    }
    if (each_clock) each_clock();
    if (w_seen && !state->b_seen && !state->polling) {
      state->polling = true;
      env.queue_read(reg::kStatus, true, [state](uint32_t, uint32_t value) {
        state->polling = false;
        if (!state->b_seen && ((value >> 1) & 1)) state->flagged = true;
      });
    }
    env.step();

    // the driver can offer and complete W in the clock it takes the write from its queue
    if (!w_seen && env.axil.write_busy && env.axil.write_op.addr == address && env.axil.w_done) {
      w_seen = true;
      hold->w_clock = env.now() - 1;
      for (int k = 0; k < kPorts; k++) {
        open[k] = !env.port[k].inflight.empty();
        marks[k] = open[k] ? env.port[k].inflight.back().serial : 0;
      }
    }
    if (!w_seen) continue;
    for (int k = 0; k < kPorts; k++) {
      const auto& inflight = env.port[k].inflight;
      if (open[k] && (inflight.empty() || inflight.front().serial > marks[k])) {
        open[k] = false;
        hold->returned = std::max(hold->returned, env.now() - 1 - hold->w_clock);
      }
    }
  }
  env.on_b = previous;
  for (int k = 0; k < kPorts; k++) hold->unanswered_ports += open[k];
  hold->b_clock = state->b_clock;
  hold->flagged = state->flagged;
  return env.ok();
}

bool judge_hold(const Hold& hold, const std::string& label, std::string* why) {
  std::printf("%s: held %llu clocks, misses returned after %llu, COMMIT_HELD %s\n", label.c_str(),
              static_cast<unsigned long long>(hold.clocks()), static_cast<unsigned long long>(hold.returned),
              hold.flagged ? "seen" : "not seen");
  bool ok = expect(hold.flagged, label + ": STATUS.COMMIT_HELD never read 1 while the aliasing write waited", why);
  ok &= expect(hold.clocks() > kUnheldLimit,
               label + ": aliasing write answered " + std::to_string(hold.clocks()) + " clocks after its W transfer",
               why);
  ok &= expect(hold.clocks() <= hold.allowance(),
               label + ": held " + std::to_string(hold.clocks()) + " clocks, bound " + std::to_string(hold.allowance()),
               why);
  return ok;
}

bool judge_unheld(const Hold& hold, const std::string& label, std::string* why) {
  std::printf("%s: answered %llu clocks after its W transfer\n", label.c_str(),
              static_cast<unsigned long long>(hold.clocks()));
  return expect(hold.clocks() <= kUnheldLimit,
                label + ": write that does not alias answered " + std::to_string(hold.clocks()) +
                    " clocks after its W transfer",
                why);
}

// Stops the beats of one memory port once a chosen beat of a read of one tile has been
// returned, until release() is called. Other ports keep returning.
class BeatGate {
 public:
  BeatGate(TopEnv& env, uint64_t tile, uint32_t after_beat) : env_(env), tile_(tile) {
    slice_ = static_cast<int>(slice_of(tile));
    AxiMemory& model = *env.memories[slice_];
    rate_ = model.config.beat_rate;
    previous_beat_ = model.on_beat;
    previous_issue_ = model.on_issue;
    model.on_issue = [this](const AxiReadRecord& read) {
      if (previous_issue_) previous_issue_(read);
      if (read.addr == tile_) issues.push_back(read.issued);
    };
    model.on_beat = [this, after_beat](const AxiReadRecord& read, uint32_t beat) {
      if (previous_beat_) previous_beat_(read, beat);
      if (read.addr != tile_) return;
      if (beat + 1 == read.beats) last_beat = env_.now();
      if (armed_ && beat == after_beat) {
        armed_ = false;
        closed = true;
        env_.memories[slice_]->config.beat_rate = 0;
      }
    };
  }

  ~BeatGate() {
    AxiMemory& model = *env_.memories[slice_];
    model.on_beat = previous_beat_;
    model.on_issue = previous_issue_;
    model.config.beat_rate = rate_;
  }

  void release() {
    closed = false;
    env_.memories[slice_]->config.beat_rate = rate_;
  }

  bool closed = false;
  uint64_t last_beat = 0;
  std::vector<uint64_t> issues;

 private:
  TopEnv& env_;
  uint64_t tile_;
  int slice_ = 0;
  double rate_ = 0.9;
  bool armed_ = true;
  std::function<void(const AxiReadRecord&, uint32_t)> previous_beat_;
  std::function<void(const AxiReadRecord&)> previous_issue_;
};

bool read_status(TopEnv& env, uint32_t* value) { return env.read_reg(reg::kStatus, value); }

// bumps without new contents, with no traffic on the slot
bool bump(TopEnv& env, Surface& surface, int count) {
  for (int i = 0; i < count; i++) {
    surface.descriptor.version = version_after(surface.descriptor.version, 1);
    env.queue_commit(surface.slot, surface.descriptor);
  }
  return env.run([&env] { return env.axil.idle(); }, 40000 + 200 * uint64_t(count), "version bumps");
}

}  // namespace

// partition masks rewritten under load

bool test_partition_rewrite(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.85, 0.85);

  Surface compositor = env.make_surface(30, 2, 96, 64, 0);
  Surface left_eye = env.make_surface(32, 2, 64, 64, 2);
  Surface right_eye = env.make_surface(33, 2, 64, 64, 3);
  Surface streamed = env.make_surface(31, 2, 512, 512, 1);
  for (const Surface* surface : {&compositor, &left_eye, &right_eye, &streamed}) {
    if (!env.commit(surface->slot, surface->descriptor, true)) return settle(env, why);
  }
  Stream stream(streamed);
  auto traffic = [&] {
    top_up(env, {0, 1}, [&] { return mixed_quad(env, compositor); }, 2);
    top_up(env, {2}, [&] { return mixed_quad(env, left_eye); }, 2);
    top_up(env, {3}, [&] { return mixed_quad(env, right_eye); }, 2);
    top_up(env, {4, 5, 6, 7}, [&] { return stream.next(env); }, 4);
  };

  // masks and modes rewritten while the compositor, both eyes and the streamer run
  int rewrites = 0;
  int stereo_writes = 0;
  uint64_t next = env.now() + 200;
  while (env.ok() && rewrites < 80) {
    traffic();
    if (env.now() >= next && env.axil.idle()) {
      uint32_t pick = env.below(10);
      if (pick < 6) {
        int context = static_cast<int>(env.below(4));
        uint32_t mask = env.chance(0.1) ? 0 : env.chance(0.1) ? 0xFFFF : (env.random_word() & 0xFFFF);
        env.queue_write(reg::context(context, reg::kWayMask), mask);
      } else {
        uint32_t mode = env.below(3);
        uint32_t stereo_a = env.chance(0.5) ? 2 : env.below(8);
        uint32_t stereo_b = env.chance(0.5) ? 3 : env.below(8);
        stereo_writes += mode == 2;
        env.queue_write(reg::kControl, mode | stereo_a << 4 | stereo_b << 8);
      }
      rewrites++;
      next = env.now() + 150 + env.below(450);
    }
    env.step();
  }
  for (auto& client : env.port) client.queue.clear();
  if (!env.drain()) return settle(env, why);
  std::printf("%d mask and mode writes under load, %d of them into stereo mode\n", rewrites, stereo_writes);

  // lines of the compositor outside every other context's mask survive the streamer
  const std::vector<std::pair<uint32_t, uint32_t>> layout = {
      {reg::kControl, 1},
      {uint32_t(reg::context(0, reg::kWayMask)), 0x000F},
      {uint32_t(reg::context(1, reg::kWayMask)), 0xFFFF},
      {uint32_t(reg::context(2, reg::kWayMask)), 0x0F00},
      {uint32_t(reg::context(3, reg::kWayMask)), 0xF000},
  };
  for (const auto& write : layout) env.queue_write(write.first, write.second);
  if (!env.run([&env] { return env.axil.idle(); }, 20000, "partition setup")) return settle(env, why);

  auto stream_only = [&] { top_up(env, {6, 7}, [&] { return stream.next(env); }, 4); };
  auto run_stream = [&](uint64_t beats) {
    uint64_t target = env.counts.fill_beats[1] + beats;
    while (env.ok() && env.counts.fill_beats[1] < target) {
      stream_only();
      env.step();
    }
    return env.ok();
  };

  // one pass over a working set from an L1 that has never read it, so every sector asks the L2
  auto pass = [&](const Surface& working, int port, uint64_t* misses) {
    uint64_t before[kNumStats] = {};
    uint64_t after[kNumStats] = {};
    for (int counter : {kL2Hits, kL2Misses}) env.read_stat(0, counter, &before[counter]);
    read_all(env, working, port);
    while (env.ok() && env.port[port].busy()) {
      stream_only();
      env.step();
    }
    for (int counter : {kL2Hits, kL2Misses}) env.read_stat(0, counter, &after[counter]);
    *misses = after[kL2Misses] - before[kL2Misses];
    std::printf("working set %u from port %d: L2 %llu hits, %llu misses\n", working.slot, port,
                static_cast<unsigned long long>(after[kL2Hits] - before[kL2Hits]),
                static_cast<unsigned long long>(*misses));
    return env.ok();
  };

  // Each working set is installed from 8 clocks after the B response of a write and read
  // once more after 1 MiB of streaming. Lines read only once stay as old as the streamer's
  // under RRIP, so any allocation of the streamer in ways 0 to 3 would evict some of them.
  auto survives = [&](uint32_t slot, int port, uint32_t address, uint32_t value, const std::string& label) {
    Surface working = env.make_surface(slot, 2, 64, 32, 0);
    if (!env.commit(working.slot, working.descriptor, true)) return false;
    bool written = false;
    env.queue_write(address, value, 0xF, true, [&written](uint32_t, uint32_t) { written = true; });
    while (env.ok() && !written) {
      stream_only();
      env.step();
    }
    for (int i = 0; i < 8; i++) {
      stream_only();
      env.step();
    }
    uint64_t misses = 0;
    if (!pass(working, port, &misses) || !run_stream(32768) || !pass(working, port + 1, &misses)) return false;
    return expect(misses == 0, label + ": " + std::to_string(misses) +
                                   " compositor lines were lost from ways outside every other allocation mask",
                  why);
  };
  // the streamer first fills ways 0 to 3 with lines as old as the working sets will be
  if (!run_stream(32768)) return settle(env, why);
  survives(34, 0, reg::context(1, reg::kWayMask), 0xFFF0, "partitioned, streamer mask 0xFFF0");
  survives(35, 2, reg::kControl, 2 | 1 << 4 | 2 << 8, "stereo, STEREO_A 1 STEREO_B 2");
  survives(36, 4, reg::kControl, 2 | 3 << 4 | 1 << 8, "stereo, STEREO_A 3 STEREO_B 1");
  for (auto& client : env.port) client.queue.clear();
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

// version wrap under traffic from every port

bool test_wrap_traffic(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.8, 0.8);
  std::vector<int> all = {0, 1, 2, 3, 4, 5, 6, 7};

  Surface bumped = env.make_surface(240, 2, 48, 32, 1);
  std::vector<Surface> others = {env.make_surface(241, 1, 96, 48, 2), env.make_surface(242, 3, 32, 32, 3)};
  VersionHistory history;
  if (!env.commit(bumped.slot, bumped.descriptor, true)) return settle(env, why);
  history.commit(bumped.descriptor.version, env.now(), false);
  for (const auto& surface : others) {
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
  }

  bool bumped_traffic = true;
  auto traffic = [&] {
    for (int k : all) {
      while (env.port[k].queue.size() < 3) {
        if (bumped_traffic && env.chance(0.5)) {
          env.issue(k, mixed_quad(env, bumped));
        } else {
          env.issue(k, mixed_quad(env, others[env.below(others.size())]));
        }
      }
    }
  };

  std::vector<uint64_t> holds;
  uint64_t worst = 0;
  uint64_t worst_allowance = 0;
  int unheld = 0;
  auto commit = [&](const std::string& label) {
    bool aliases = history.must_alias(bumped.descriptor.version, env.now(), kResetRate);
    Hold hold;
    if (!timed_commit(env, bumped.slot, bumped.descriptor, &hold, traffic)) return false;
    bool held = aliases || hold.clocks() > kUnheldLimit;
    history.commit(bumped.descriptor.version, hold.b_clock, held);
    bumped_traffic = true;
    if (!held) {
      unheld++;
      return true;
    }
    holds.push_back(hold.clocks());
    if (hold.clocks() > worst) {
      worst = hold.clocks();
      worst_allowance = hold.allowance();
    }
    std::string text = label + " to version " + std::to_string(bumped.descriptor.version);
    if (aliases) return judge_hold(hold, text, why);
    std::printf("%s: held %llu clocks without a certain alias\n", text.c_str(),
                static_cast<unsigned long long>(hold.clocks()));
    return expect(hold.clocks() <= hold.allowance(), text + ": held past the bound", why);
  };
  auto run_traffic = [&](int clocks) {
    for (int i = 0; i < clocks && env.ok(); i++) {
      traffic();
      env.step();
    }
  };

  // new contents, legal only with no quad of the slot outstanding
  auto rewrite = [&] {
    bumped_traffic = false;
    if (!wait_slot_idle(env, bumped.slot, traffic)) return false;
    env.fill_random(bumped);
    return true;
  };

  // sequential bumps under traffic, every 40th with new contents, wrapping past every version
  for (int i = 1; i <= 300 && env.ok(); i++) {
    if (i % 40 == 0 && !rewrite()) break;
    bumped.descriptor.version = version_after(bumped.descriptor.version, 1);
    if (!commit("bump " + std::to_string(i))) break;
    run_traffic(4);
  }
  std::printf("%d bumps answered without a hold\n", unheld);

  // returns to recent versions, each with new contents
  for (int i = 0; i < 6 && env.ok(); i++) {
    if (!rewrite()) break;
    int back = 1 + static_cast<int>(env.below(3));
    bumped.descriptor.version = version_after(bumped.descriptor.version, -back);
    if (!commit("return by " + std::to_string(back))) break;
    run_traffic(200);
  }
  for (auto& client : env.port) client.queue.clear();
  if (!env.drain()) return settle(env, why);
  for (int k : all) read_all(env, bumped, k);
  if (!env.drain()) return settle(env, why);

  std::printf("%zu holds measured, worst hold %llu clocks (bound with miss return %llu)\n", holds.size(),
              static_cast<unsigned long long>(worst), static_cast<unsigned long long>(worst_allowance));
  return settle(env, why) && why->empty();
}

// a bump races a fill for the old version, then the old version returns

bool test_version_race(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.write_reg(reg::kScrubRate, kSlowRate);

  Surface surface = env.make_surface(250, 2, 64, 32, 2);
  surface.descriptor.version = 5;
  if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);

  int races = 0;
  for (uint32_t tile = 0; tile < 4 && env.ok(); tile++) {
    uint32_t tile_x = 2 * tile;
    uint32_t tile_y = tile % 4;
    uint64_t address = surface.descriptor.base + tile_offset(surface.descriptor, tile_x, tile_y);
    BeatGate gate(env, address, 3);

    // line 0 is answered while beats 4 to 7 of the tile stay in memory
    env.issue(0, env.bilinear(surface, tile_x * 8 + 1, tile_y * 8 + 1));
    if (!env.run([&env] { return !env.port[0].busy(); }, 20000, "line 0 of the raced tile")) break;
    if (!expect(gate.closed, "the read of the raced tile returned before its line 0 was answered", why)) break;

    // rewrite, bump, and return to the version the old fill carries
    for (uint32_t y = tile_y * 8; y < tile_y * 8 + 8; y++) {
      for (uint32_t x = tile_x * 8; x < tile_x * 8 + 8; x++) write_texel(env.memory, surface.descriptor, x, y, env.random_word());
    }
    uint32_t old_version = surface.descriptor.version;
    surface.descriptor.version = version_after(old_version, 1);
    if (!env.commit(surface.slot, surface.descriptor)) break;
    surface.descriptor.version = old_version;
    uint64_t second_write = env.now();
    Hold hold;
    if (!timed_commit(env, surface.slot, surface.descriptor, &hold, nullptr)) break;
    judge_hold(hold, "return to version " + std::to_string(old_version) + " over tile " + std::to_string(tile), why);

    // both lines of the tile from the L1 that held line 0 and from fresh ones, while the old beats return
    gate.release();
    env.issue(0, env.bilinear(surface, tile_x * 8 + 1, tile_y * 8 + 1));
    env.issue(1 + tile, env.bilinear(surface, tile_x * 8 + 2, tile_y * 8 + 1));
    env.issue(1 + tile, env.bilinear(surface, tile_x * 8 + 2, tile_y * 8 + 5));
    if (!env.drain()) break;
    bool fetched = false;
    for (uint64_t issued : gate.issues) fetched |= issued > second_write;
    expect(fetched, "tile " + std::to_string(tile) + " was not read again after the version returned", why);
    races++;
  }
  std::printf("%d raced tiles\n", races);
  return settle(env, why) && why->empty();
}

// a wrap onto a line resident in an L1 while a miss of the old era is outstanding

bool test_wrap_outstanding(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.write_reg(reg::kScrubRate, kSlowRate);

  Surface surface = env.make_surface(260, 2, 64, 32, 4);
  surface.descriptor.version = 9;
  uint32_t first = surface.descriptor.version;
  if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
  read_all(env, surface, 0);
  if (!env.drain()) return settle(env, why);

  // new contents two versions before the wrap, so the lines of the first version are stale
  if (!bump(env, surface, 253)) return settle(env, why);
  env.fill_random(surface);
  if (!bump(env, surface, 2)) return settle(env, why);

  // a miss of the slot held in memory for longer than a whole hold
  uint64_t tile = surface.descriptor.base + tile_offset(surface.descriptor, 7, 3);
  BeatGate gate(env, tile, 0);
  env.issue(3, env.bilinear(surface, 7 * 8 + 2, 3 * 8 + 2));
  if (!env.run([&gate] { return gate.closed; }, 20000, "first beat of the slow miss")) return settle(env, why);

  surface.descriptor.version = first;
  uint64_t open_until = 0;
  Hold hold;
  auto release_later = [&] {
    if (!open_until) open_until = env.now() + kHoldBound + 2000;
    if (gate.closed && env.now() >= open_until) gate.release();
  };
  if (!timed_commit(env, surface.slot, surface.descriptor, &hold, release_later, 40000)) return settle(env, why);
  std::printf("wrap to version %u held %llu clocks, slow miss returned %llu clocks after the W transfer\n", first,
              static_cast<unsigned long long>(hold.clocks()),
              static_cast<unsigned long long>(gate.last_beat > hold.w_clock ? gate.last_beat - hold.w_clock : 0));
  expect(hold.flagged, "STATUS.COMMIT_HELD never read 1 during the wrap", why);
  expect(gate.last_beat && gate.last_beat < hold.b_clock,
         "the wrap was answered before the miss outstanding at its hold had returned", why);
  expect(hold.clocks() <= (gate.last_beat - hold.w_clock) + kHoldBound + kHoldSlack,
         "wrap held past the bound after its outstanding miss returned", why);

  // the L1 that held the first version reads the new contents
  read_all(env, surface, 0);
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

// a texture port that takes no response for the whole pass

bool test_wrap_blocked_port(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.write_reg(reg::kScrubRate, kSlowRate);
  const int blocked = 5;

  Surface surface = env.make_surface(270, 2, 64, 32, 5);
  uint32_t first = surface.descriptor.version;
  if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);

  // the port's reorder queue fills with quads that keep lines of the first version in use
  env.port[blocked].ready_rate = 0.0;
  for (int i = 0; i < 80; i++) env.issue(blocked, mixed_quad(env, surface));
  auto memory_idle = [&env] {
    for (const auto& model : env.memories) {
      if (!model->idle()) return false;
    }
    return true;
  };
  env.idle_clocks(1000);
  if (!env.run(memory_idle, 20000, "misses of the blocked port")) return settle(env, why);
  env.idle_clocks(200);
  uint64_t queued = env.port[blocked].inflight.size();
  if (!bump(env, surface, 255)) return settle(env, why);

  surface.descriptor.version = first;
  Hold hold;
  if (!timed_commit(env, surface.slot, surface.descriptor, &hold, nullptr, 30000)) return settle(env, why);
  std::printf("%llu quads waiting on port %d through the hold, none answered\n",
              static_cast<unsigned long long>(queued), blocked);
  hold.returned = 0;
  judge_hold(hold, "wrap with a blocked port", why);
  expect(env.port[blocked].answered == 0, "a response was taken on the blocked port", why);

  env.port[blocked].ready_rate = 1.0;
  if (!env.drain()) return settle(env, why);

  // new contents under a later version reach the port that held the old lines
  env.fill_random(surface);
  surface.descriptor.version = version_after(surface.descriptor.version, 1);
  if (!env.commit(surface.slot, surface.descriptor)) return settle(env, why);
  read_all(env, surface, blocked);
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

// resets during a pass and during a held write

bool test_scrub_reset(TopEnv& env, const Options&, std::string* why) {
  std::vector<int> all = {0, 1, 2, 3, 4, 5, 6, 7};
  for (int round = 0; round < 3 && env.ok(); round++) {
    // a VERSION write and a read are offered from the first clock after the walk
    uint64_t answered = 0;
    env.on_b = [&answered](const AxilOp& op, uint64_t clock) {
      if (op.addr == reg::slot(1, kWordVersion) && !answered) answered = clock;
    };
    if (!env.start(5 + round, round > 0)) return settle(env, why);
    env.retire_regions();
    if (round > 0) {
      if (!env.run([&env] { return env.axil.idle(); }, 2000, "write after the walk")) return settle(env, why);
      std::printf("round %d: version write offered at the end of the walk answered %llu clocks later\n", round,
                  static_cast<unsigned long long>(answered - env.init_clock));
      expect(answered - env.init_clock <= kUnheldLimit,
             "a version write in the first clock after the walk was held, no version can be resident", why);
      uint32_t status = 0;
      read_status(env, &status);
      expect(!((status >> 1) & 1), "STATUS.COMMIT_HELD reads 1 after reset", why);
    }
    env.on_b = nullptr;
    env.set_backpressure(0.8, 0.8);
    env.write_reg(reg::kScrubRate, round == 0 ? kFullRate : kSlowRate);

    Surface surface = env.make_surface(280 + round, 2, 64, 32, round);
    surface.descriptor.version = 200;
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    for (int k : all) read_all(env, surface, k);
    if (!env.drain()) return settle(env, why);
    if (!bump(env, surface, 255)) return settle(env, why);

    if (round == 0) {
      // reset in mid-pass with traffic
      for (int k : all) {
        for (int i = 0; i < 40; i++) env.issue(k, mixed_quad(env, surface));
      }
      env.idle_clocks(static_cast<int>(kPassBound / 2 + env.below(1000)));
    } else if (round == 1) {
      // reset while an aliasing write is held
      env.fill_random(surface);
      surface.descriptor.version = 200;
      env.queue_commit(surface.slot, surface.descriptor);
      uint32_t status = 0;
      bool held = false;
      for (int i = 0; i < 20 && env.ok() && !held; i++) {
        read_status(env, &status);
        held = (status >> 1) & 1;
      }
      expect(held, "the aliasing write was not held before the reset", why);
      env.idle_clocks(static_cast<int>(env.below(2000)));
    } else {
      // the records are clear: a wrap after reset is held again
      env.fill_random(surface);
      surface.descriptor.version = 200;
      Hold hold;
      if (!timed_commit(env, surface.slot, surface.descriptor, &hold, nullptr)) return settle(env, why);
      judge_hold(hold, "wrap after two resets", why);
      for (int k : all) read_all(env, surface, k);
      if (!env.drain()) return settle(env, why);
    }
  }
  return settle(env, why) && why->empty();
}

// the write channel behind a held write

bool test_held_channel(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.write_reg(reg::kScrubRate, kSlowRate);
  Surface surface = env.make_surface(290, 2, 64, 32, 6);
  uint32_t first = surface.descriptor.version;
  if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
  read_all(env, surface, 0);
  if (!env.drain()) return settle(env, why);
  if (!bump(env, surface, 255)) return settle(env, why);

  // the aliasing write, then three register writes behind it, every AW and W offered at once
  struct Write {
    Write(uint32_t address, uint32_t value) : addr(address), data(value) {}
    uint32_t addr;
    uint32_t data;
    bool aw = false;
    bool w = false;
    uint64_t aw_clock = 0;
    uint64_t w_clock = 0;
    uint64_t b_clock = 0;
    RegisterAccess expected;
  };
  std::vector<Write> writes = {
      Write(reg::slot(int(surface.slot), kWordVersion), first),
      Write(reg::kErrIrqEn, 0x3),
      Write(reg::context(6, reg::kWeight), 7),
      Write(reg::kBeatCap, 200),
  };
  surface.descriptor.version = first;
  size_t offered = 1;
  size_t answered = 0;
  std::deque<uint32_t> reads = {reg::kStatus, reg::kId, uint32_t(reg::context(6, reg::kWeight)), reg::kStatus};
  bool ar_done = false;
  std::vector<std::pair<uint32_t, uint64_t>> read_results;
  bool status_held = false;
  uint64_t begin = env.now();

  env.axil_drive = [&](Vdut* d) {
    size_t next_aw = 0;
    while (next_aw < offered && writes[next_aw].aw) next_aw++;
    size_t next_w = 0;
    while (next_w < offered && writes[next_w].w) next_w++;
    d->s_axil_awvalid = next_aw < offered;
    if (next_aw < offered) d->s_axil_awaddr = static_cast<uint16_t>(writes[next_aw].addr);
    d->s_axil_wvalid = next_w < offered;
    if (next_w < offered) {
      d->s_axil_wdata = writes[next_w].data;
      d->s_axil_wstrb = 0xF;
    }
    d->s_axil_bready = 1;
    d->s_axil_arvalid = !reads.empty() && !ar_done;
    if (!reads.empty()) d->s_axil_araddr = static_cast<uint16_t>(reads.front());
    d->s_axil_rready = 1;
  };
  env.axil_observe = [&](Vdut* d, uint64_t clock) {
    if (d->s_axil_bvalid) {
      if (answered >= offered || !writes[answered].aw || !writes[answered].w) {
        env.fail("B response without a complete write");
      } else {
        Write& write = writes[answered];
        write.b_clock = clock;
        write.expected = env.registers.write(write.addr, write.data, 0xF);
        if (write.expected.commit) env.reference.commit(write.expected.slot, write.expected.descriptor, clock);
        if (d->s_axil_bresp != write.expected.resp) {
          env.fail("write " + hex(write.addr) + ": BRESP " + std::to_string(d->s_axil_bresp));
        }
        answered++;
        env.note_progress();
      }
    }
    if (d->s_axil_awvalid && d->s_axil_awready) {
      for (auto& write : writes) {
        if (!write.aw) {
          write.aw = true;
          write.aw_clock = clock;
          break;
        }
      }
    }
    if (d->s_axil_wvalid && d->s_axil_wready) {
      for (auto& write : writes) {
        if (!write.w) {
          write.w = true;
          write.w_clock = clock;
          break;
        }
      }
    }
    if (d->s_axil_arvalid && d->s_axil_arready) ar_done = true;
    if (d->s_axil_rvalid && ar_done && !reads.empty()) {
      uint32_t address = reads.front();
      if (address == reg::kStatus && answered == 0 && ((d->s_axil_rdata >> 1) & 1)) status_held = true;
      if (address == reg::kId && d->s_axil_rdata != kIdValue) env.fail("ID read wrong while a write was held");
      read_results.push_back({address, clock});
      reads.pop_front();
      ar_done = false;
      env.note_progress();
    }
  };

  // the aliasing write alone until it is held, then the rest
  while (env.ok() && answered < writes.size()) {
    if (env.now() - begin > 30000) {
      env.fail("writes behind the held one not answered within 30000 clocks");
      break;
    }
    if (offered == 1 && writes[0].aw && writes[0].w && env.now() > writes[0].w_clock + 40) offered = writes.size();
    if (offered > 1 && answered == 0 && reads.empty() && env.now() % 50 == 0) reads.push_back(reg::kStatus);
    env.step();
  }
  env.axil_drive = nullptr;
  env.axil_observe = nullptr;
  if (!env.ok()) return settle(env, why);

  uint64_t release = writes[0].b_clock;
  int taken_aw = 0;
  int taken_w = 0;
  for (size_t i = 1; i < writes.size(); i++) {
    taken_aw += writes[i].aw_clock < release;
    taken_w += writes[i].w_clock < release;
  }
  int reads_while_held = 0;
  for (const auto& result : read_results) {
    reads_while_held += result.second > writes[0].w_clock + 40 && result.second < release;
  }
  std::printf("held %llu clocks, %d AW and %d W transfers taken behind it, %d reads answered while held\n",
              static_cast<unsigned long long>(release - writes[0].w_clock), taken_aw, taken_w, reads_while_held);
  expect(release - writes[0].w_clock > kUnheldLimit, "the aliasing write was not held", why);
  expect(status_held, "STATUS.COMMIT_HELD did not read 1 while the write was held", why);
  expect(taken_aw <= 2 && taken_w <= 2, "more than two address or data transfers taken behind a held write", why);
  expect(writes[3].aw_clock >= release || writes[3].w_clock >= release,
         "the third write behind a held one was taken before its release", why);
  expect(reads_while_held >= 2, "reads were not served while the write was held", why);
  for (size_t i = 1; i < writes.size(); i++) {
    expect(writes[i].b_clock > writes[i - 1].b_clock, "B responses out of order", why);
  }
  env.queue_read(reg::context(6, reg::kWeight));
  env.queue_read(reg::kBeatCap);
  read_all(env, surface, 0);
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

// SCRUB_RATE at both ends of its range

bool test_scrub_rate(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  for (uint32_t rate : {0u, 257u, 511u}) {
    uint32_t resp = 0;
    env.write_reg(reg::kScrubRate, rate, 0xF, &resp);
    expect(resp == 2, "SCRUB_RATE of " + std::to_string(rate) + " answered OKAY", why);
  }
  uint32_t value = 0;
  env.read_reg(reg::kScrubRate, &value);
  expect(value == 16, "SCRUB_RATE reads " + std::to_string(value) + " after refused writes", why);

  // A version that stopped being current three full-rate passes ago is no longer resident at
  // rate 256, but is at rate 1, where a pass takes over 500,000 clocks.
  for (uint32_t rate : {kFullRate, 1u}) {
    env.write_reg(reg::kScrubRate, rate);
    Surface surface = env.make_surface(rate == 1 ? 301 : 300, 2, 64, 32, 7);
    uint32_t first = surface.descriptor.version;
    if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
    for (int k = 0; k < kPorts; k++) read_all(env, surface, k);
    if (!env.drain()) return settle(env, why);
    surface.descriptor.version = version_after(first, 1);
    if (!env.commit(surface.slot, surface.descriptor)) return settle(env, why);
    env.idle_clocks(static_cast<int>(3 * kPassBound + 500));

    env.fill_random(surface);
    surface.descriptor.version = first;
    Hold hold;
    if (!timed_commit(env, surface.slot, surface.descriptor, &hold, nullptr)) return settle(env, why);
    std::string label = "SCRUB_RATE " + std::to_string(rate) + ", return to version " + std::to_string(first);
    if (rate == kFullRate) {
      judge_unheld(hold, label, why);
    } else {
      judge_hold(hold, label, why);
    }
    for (int k = 0; k < kPorts; k++) read_all(env, surface, k);
    if (!env.drain()) return settle(env, why);
  }
  return settle(env, why) && why->empty();
}

// throughput while passes run at the reset rate

bool test_throughput_scrub(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start()) return settle(env, why);

  // resident lines of another slot, then a bump: only a pass that starts after the bump and
  // completes lets the old version return without a hold
  Surface other = env.make_surface(510, 2, 64, 32, 1);
  uint32_t first = other.descriptor.version;
  if (!env.commit(other.slot, other.descriptor, true)) return settle(env, why);
  for (int k = 0; k < kPorts; k++) read_all(env, other, k);
  if (!env.drain()) return settle(env, why);
  other.descriptor.version = version_after(first, 1);
  if (!env.commit(other.slot, other.descriptor)) return settle(env, why);
  uint64_t bumped = env.now();

  if (!run_throughput(env, options, why)) return false;
  std::printf("trace ended %llu clocks after the bump of slot %u\n", static_cast<unsigned long long>(env.now() - bumped),
              other.slot);

  env.fill_random(other);
  other.descriptor.version = first;
  Hold hold;
  if (!timed_commit(env, other.slot, other.descriptor, &hold, nullptr)) return settle(env, why);
  judge_unheld(hold, "return of slot " + std::to_string(other.slot) + " to version " + std::to_string(first) +
                         " after the trace, so a whole pass ran during it", why);
  for (int k = 0; k < kPorts; k++) read_all(env, other, k);
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

}  // namespace top
