#include <algorithm>
#include <cstdio>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "top_tests.h"

namespace top {

namespace {

constexpr int kCopies = 4;
// more slots than a 16-entry descriptor cache holds
constexpr int kManySlots = 24;
constexpr int kQueueDepth = 4;
// more quads than the reorder queue holds, so the ones behind them wait before the tag stage
constexpr int kReorderFill = 64;
// quads of the slot behind them, enough to stall the port
constexpr int kHeldQuads = 48;
// a port counts as stalled when it has taken no quad for this long
constexpr uint64_t kStallClocks = 300;

// Surfaces of one slot at different bases. Every commit points the slot at the next one
// under the next version, so a quad's data tells which descriptor it used.
class Rotation {
 public:
  Rotation(TopEnv& env, uint32_t slot, uint32_t texel, uint32_t width, uint32_t height, uint32_t context,
           int copies) {
    surfaces_.push_back(env.make_surface(slot, texel, width, height, context));
    for (int i = 1; i < copies; i++) surfaces_.push_back(env.copy_layout(surfaces_[0]));
    surfaces_[0].descriptor.version = env.below(16);
    current_ = surfaces_[0].descriptor;
  }

  void add(const Surface& surface) { surfaces_.push_back(surface); }
  const Surface& surface() const { return surfaces_[0]; }
  uint32_t slot() const { return surfaces_[0].slot; }
  uint32_t commits() const { return commits_; }
  uint32_t version_address() const { return reg::slot(static_cast<int>(slot()), kWordVersion); }

  bool start(TopEnv& env) { return env.commit(slot(), current_, true); }

  // Only the words that differ from the committed descriptor are written, so a commit queued
  // behind others writes every word.
  void advance(TopEnv& env) {
    index_ = (index_ + 1) % surfaces_.size();
    uint32_t version = current_.version;
    current_ = surfaces_[index_].descriptor;
    current_.version = (version + 1) & 0xFF;
    commits_++;
    env.queue_commit(slot(), current_, !env.axil.idle());
  }

  void bump(TopEnv& env) {
    current_.version = (current_.version + 1) & 0xFF;
    commits_++;
    env.queue_write(version_address(), current_.version);
  }

 private:
  std::vector<Surface> surfaces_;
  Descriptor current_;
  size_t index_ = 0;
  uint32_t commits_ = 0;
};

// Quads of the watched slots, sorted by how they met the commits of their slot.
struct Crossings {
  uint64_t quads = 0;
  uint64_t crossed = 0;
  uint64_t crossed_twice = 0;
  uint64_t deepest = 0;
  uint64_t before_b[kPorts] = {};
  uint64_t at_b[kPorts] = {};

  uint64_t total_before_b() const {
    uint64_t sum = 0;
    for (uint64_t count : before_b) sum += count;
    return sum;
  }
  uint64_t total_at_b() const {
    uint64_t sum = 0;
    for (uint64_t count : at_b) sum += count;
    return sum;
  }
  void print(const std::string& label) const {
    std::printf("%s: %llu quads, %llu answered after a later commit, %llu after two, at most %llu; %llu accepted "
                "the clock before B, %llu at B\n",
                label.c_str(), static_cast<unsigned long long>(quads), static_cast<unsigned long long>(crossed),
                static_cast<unsigned long long>(crossed_twice), static_cast<unsigned long long>(deepest),
                static_cast<unsigned long long>(total_before_b()), static_cast<unsigned long long>(total_at_b()));
  }
};

void watch(TopEnv& env, Crossings* crossings, const std::set<uint32_t>& slots) {
  env.on_answer = [&env, crossings, slots](int port, const Pending& pending, const QuadResponse&, uint64_t clock) {
    uint32_t slot = pending.quad.slot;
    if (!slots.count(slot)) return;
    crossings->quads++;
    uint64_t later = 0;
    bool before = false;
    for (const Commit& commit : env.reference.history(slot)) {
      if (commit.reset) continue;
      later += commit.clock > pending.accepted && commit.clock <= clock;
      before |= commit.clock == pending.accepted + 1;
    }
    crossings->crossed += later >= 1;
    crossings->crossed_twice += later >= 2;
    crossings->deepest = std::max(crossings->deepest, later);
    crossings->before_b[port] += before;
    const Commit& used = env.reference.in_force(slot, pending.accepted);
    crossings->at_b[port] += !used.reset && used.clock == pending.accepted;
  };
}

bool ports_busy(const TopEnv& env, const std::vector<int>& ports) {
  for (int k : ports) {
    if (env.port[k].busy()) return true;
  }
  return false;
}

bool memories_idle(const TopEnv& env) {
  for (const auto& model : env.memories) {
    if (!model->idle()) return false;
  }
  return true;
}

void keep_queued(TopEnv& env, const std::vector<int>& ports, const std::function<Quad()>& make, size_t depth) {
  for (int k : ports) {
    while (env.port[k].queue.size() < depth) env.issue(k, make());
  }
}

Quad lane_quad(TopEnv& env, const Surface& surface) {
  if (env.chance(0.5)) return env.bilinear(surface, env.below(surface.width), env.below(surface.height));
  return env.scattered(surface);
}

// one-tile surfaces that push a slot out of a port's 16-entry descriptor cache
std::vector<Surface> filler_surfaces(TopEnv& env, uint32_t first_slot, uint32_t context) {
  std::vector<Surface> fillers;
  for (int i = 0; i < kManySlots; i++) {
    fillers.push_back(env.make_surface(first_slot + i, 2, 8, 8, context));
    if (!env.commit(fillers.back().slot, fillers.back().descriptor, true)) break;
  }
  return fillers;
}

void evict(TopEnv& env, const std::vector<Surface>& fillers, const std::vector<int>& ports) {
  for (int k : ports) {
    for (const Surface& filler : fillers) env.issue(k, env.bilinear(filler, env.below(8), env.below(8)));
  }
}

// Waits until a port with response ready held low stops taking quads.
bool wait_stalled(TopEnv& env, int port, const std::function<void()>& each_clock) {
  uint64_t count = env.port[port].accepted;
  uint64_t since = env.now();
  uint64_t begin = env.now();
  while (env.ok()) {
    if (env.port[port].accepted != count) {
      count = env.port[port].accepted;
      since = env.now();
    }
    if (env.now() - since >= kStallClocks && env.port[port].offering) return true;
    if (env.now() - begin > 20000) {
      env.fail("port " + std::to_string(port) + " did not stall with its responses held, " +
               std::to_string(env.port[port].inflight.size()) + " quads accepted and " +
               std::to_string(env.port[port].queue.size()) + " queued");
      return false;
    }
    if (each_clock) each_clock();
    env.step();
  }
  return false;
}

// quads of a slot that sit behind a full reorder queue, not yet looked up
int held_before_tags(const TopEnv& env, int port, uint32_t slot, uint64_t answered) {
  const TextureClient& client = env.port[port];
  if (client.answered != answered) return 0;
  int ahead = 0;
  int held = 0;
  for (const Pending& pending : client.inflight) {
    if (pending.quad.slot == slot && ahead >= kReorderFill) held++;
    ahead++;
  }
  return held;
}

bool settled_drain(TopEnv& env, std::string* why) {
  if (!env.drain()) return settle(env, why);
  return true;
}

// every sector of a band of rows of a surface of 32-bit texels, four lanes per quad
void read_rows(TopEnv& env, const Surface& surface, int port, uint32_t first_row, uint32_t end_row) {
  Quad quad;
  quad.slot = surface.slot;
  for (uint32_t y = first_row; y < end_row; y += 4) {
    for (uint32_t x = 0; x < surface.width; x += 4) {
      int lane = 0;
      while ((quad.lane_valid >> lane) & 1) lane++;
      quad.lane_valid |= 1 << lane;
      quad.x[lane] = static_cast<uint16_t>(x + env.below(4));
      quad.y[lane] = static_cast<uint16_t>(y + env.below(4));
      if (quad.lane_valid == 0xF) {
        env.issue(port, quad);
        quad.lane_valid = 0;
      }
    }
  }
  if (quad.lane_valid) env.issue(port, quad);
}

// tiles of the kinds of write_tile, picked in turn with some jitter
void encode_tiles(TopEnv& env, const Surface& surface, const std::vector<int>& kinds) {
  uint32_t tiles_x = (surface.width * 4 + 31) / 32;
  uint32_t tiles_y = (surface.height + 7) / 8;
  for (uint32_t ty = 0; ty < tiles_y; ty++) {
    for (uint32_t tx = 0; tx < tiles_x; tx++) {
      write_tile(env, surface, tx, ty, kinds[(tx + ty + env.below(2)) % kinds.size()]);
    }
  }
}

}  // namespace

// more slots in rotation than a descriptor cache holds, each committed again and again

bool test_commit_desc_miss(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 0.9);

  std::vector<Rotation> slots;
  std::set<uint32_t> watched;
  for (int i = 0; i < kManySlots; i++) {
    slots.emplace_back(env, 400 + 7 * i, 2, 32, 8, i % kNumContexts, 2);
    if (!slots.back().start(env)) return settle(env, why);
    watched.insert(slots.back().slot());
  }
  Crossings crossings;
  watch(env, &crossings, watched);

  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 600; i++) {
      const Rotation& rotation = slots[(3 * k + i) % slots.size()];
      env.issue(k, env.bilinear(rotation.surface(), env.below(32), env.below(8)));
    }
  }
  uint32_t commits = 0;
  while (env.ok() && ports_busy(env, {0, 1, 2, 3, 4, 5, 6, 7})) {
    if (env.axil.idle()) {
      slots[env.below(slots.size())].advance(env);
      commits++;
    }
    env.step();
  }
  if (!settled_drain(env, why)) return false;

  crossings.print(std::to_string(commits) + " commits over " + std::to_string(slots.size()) + " slots");
  expect(crossings.crossed >= 200, "too few quads were answered after a later commit of their slot", why);
  return settle(env, why) && why->empty();
}

// commits of one slot back to back, quads of the slot cached on some ports and not on others

bool test_commit_back_to_back(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.axil.max_delay = 0;
  env.axil.b_ready_rate = 1.0;

  Rotation rotation(env, 500, 2, 32, 16, 2, kCopies);
  if (!rotation.start(env)) return settle(env, why);
  std::vector<Surface> fillers = filler_surfaces(env, 520, 6);
  if (!env.ok()) return settle(env, why);
  Crossings crossings;
  watch(env, &crossings, {rotation.slot()});

  std::vector<uint64_t> b_clocks;
  env.on_b = [&](const AxilOp& op, uint64_t clock) {
    if (op.addr == rotation.version_address()) b_clocks.push_back(clock);
  };

  // ports 0 to 3 keep the slot cached, ports 4 to 7 mix it with the fillers
  uint64_t mixed = 0;
  auto traffic = [&] {
    keep_queued(env, {0, 1, 2, 3}, [&] { return lane_quad(env, rotation.surface()); }, kQueueDepth);
    keep_queued(env, {4, 5, 6, 7}, [&] {
      if (mixed++ % 3 == 0) return lane_quad(env, rotation.surface());
      return env.bilinear(fillers[mixed % fillers.size()], env.below(8), env.below(8));
    }, kQueueDepth);
  };

  uint64_t shortest = UINT64_MAX;
  for (int burst = 0; burst < 12 && env.ok(); burst++) {
    for (int i = 0; i < 300 && env.ok(); i++) {
      traffic();
      env.step();
    }
    size_t first = b_clocks.size();
    for (int i = 0; i < 3; i++) rotation.advance(env);
    rotation.bump(env);
    while (env.ok() && !env.axil.idle()) {
      traffic();
      env.step();
    }
    for (size_t i = first + 1; i < b_clocks.size(); i++) shortest = std::min(shortest, b_clocks[i] - b_clocks[i - 1]);
  }
  for (auto& client : env.port) client.queue.clear();
  if (!settled_drain(env, why)) return false;

  std::printf("%zu commits in bursts of four, closest B responses %llu clocks apart\n", b_clocks.size(),
              static_cast<unsigned long long>(shortest));
  crossings.print("slot " + std::to_string(rotation.slot()));
  expect(b_clocks.size() == 48, "bursts incomplete", why);
  expect(crossings.crossed_twice >= 50, "too few quads were answered after two later commits of their slot", why);
  return settle(env, why) && why->empty();
}

// random traffic on slots whose base moves with every commit, one of them between raw and compressed

bool test_commit_every_base(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.9, 0.6);

  std::vector<Rotation> slots;
  std::set<uint32_t> watched;
  for (int i = 0; i < 5; i++) {
    uint32_t texel = static_cast<uint32_t>(i % 4);
    slots.emplace_back(env, 600 + 11 * i, texel, 24 + env.below(72), 8 + env.below(40), i, 3 + i % 2);
  }
  Surface packed = compressed_surface(env, 660, 32, 24, 5);
  encode_tiles(env, packed, {0, 1, 2, 4});
  Rotation layouts(env, 660, 2, 32, 24, 5, 1);
  layouts.add(packed);
  Surface second = compressed_surface(env, 660, 32, 24, 5);
  encode_tiles(env, second, {0, 1, 2, 4});
  layouts.add(second);
  slots.push_back(layouts);

  std::vector<Surface> surfaces;
  for (auto& rotation : slots) {
    if (!rotation.start(env)) return settle(env, why);
    watched.insert(rotation.slot());
    surfaces.push_back(rotation.surface());
  }
  Crossings crossings;
  watch(env, &crossings, watched);

  uint32_t per_port = static_cast<uint32_t>(std::min<uint64_t>(options.quads, 400));
  for (int k = 0; k < kPorts; k++) {
    for (uint32_t i = 0; i < per_port; i++) env.issue(k, random_quad(env, surfaces));
  }
  uint32_t commits = 0;
  while (env.ok() && ports_busy(env, {0, 1, 2, 3, 4, 5, 6, 7})) {
    if (env.axil.idle() && env.chance(0.1)) {
      Rotation& rotation = slots[env.below(slots.size())];
      if (rotation.commits() < 200) {
        rotation.advance(env);
        commits++;
      }
    }
    env.step();
  }
  if (!settled_drain(env, why)) return false;

  crossings.print(std::to_string(commits) + " commits, every one to another base");
  expect(crossings.crossed >= 100, "too few quads were answered after a later commit of their slot", why);
  return settle(env, why) && why->empty();
}

// quads held in the front end behind a full reorder queue while their slot is committed

bool test_commit_held_input(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 0.7);

  Rotation rotation(env, 530, 2, 32, 16, 3, kCopies);
  if (!rotation.start(env)) return settle(env, why);
  Surface filler = env.make_surface(531, 2, 16, 8, 4);
  if (!env.commit(filler.slot, filler.descriptor, true)) return settle(env, why);
  std::vector<Surface> fillers = filler_surfaces(env, 540, 4);
  if (!env.ok()) return settle(env, why);
  Crossings crossings;
  watch(env, &crossings, {rotation.slot()});

  int held_total = 0;
  uint64_t slowest = 0;
  for (int round = 0; round < 8 && env.ok(); round++) {
    int held_port = round;
    std::vector<int> others;
    for (int k = 0; k < kPorts; k++) {
      if (k != held_port) others.push_back(k);
    }
    auto traffic = [&] { keep_queued(env, others, [&] { return lane_quad(env, rotation.surface()); }, 2); };

    // in odd rounds the first of the quads ahead also push the slot out of the descriptor cache
    env.port[held_port].ready_rate = 0.0;
    uint64_t answered = env.port[held_port].answered;
    int ahead = 0;
    if (round % 2) {
      evict(env, fillers, {held_port});
      ahead = kManySlots;
    }
    for (; ahead < kReorderFill; ahead++) env.issue(held_port, env.bilinear(filler, env.below(16), env.below(8)));
    for (int i = 0; i < kHeldQuads; i++) env.issue(held_port, lane_quad(env, rotation.surface()));
    if (!wait_stalled(env, held_port, traffic)) break;
    int held = held_before_tags(env, held_port, rotation.slot(), answered);
    held_total += held;
    expect(held > 0, "round " + std::to_string(round) + ": no quad of the slot waits behind the full reorder queue",
           why);

    // two commits while the quads wait, neither held by the stalled port, then the port lets go
    for (int i = 0; i < 2; i++) rotation.advance(env);
    uint64_t w_clock = 0;
    env.on_b = [&](const AxilOp& op, uint64_t clock) {
      if (op.addr != rotation.version_address()) return;
      slowest = std::max(slowest, w_clock ? clock - w_clock : UINT64_MAX);
      w_clock = 0;
    };
    while (env.ok() && !env.axil.idle()) {
      traffic();
      env.step();
      bool version_write = env.axil.write_busy && env.axil.write_op.addr == rotation.version_address();
      if (version_write && env.axil.w_done && !env.axil.b_seen && !w_clock) w_clock = env.now() - 1;
    }
    env.on_b = nullptr;
    for (int i = 0; i < 50 && env.ok(); i++) {
      traffic();
      env.step();
    }
    env.port[held_port].ready_rate = 0.7;
    for (auto& client : env.port) client.queue.clear();
    if (!settled_drain(env, why)) return false;
  }

  std::printf("%d quads of slot %u held behind full reorder queues through two commits, B at most %llu clocks "
              "after W\n",
              held_total, rotation.slot(), static_cast<unsigned long long>(slowest));
  expect(slowest > 0 && slowest <= kUnheldLimit,
         "a VERSION write waited " + std::to_string(slowest) + " clocks for a port that takes no response", why);
  crossings.print("slot " + std::to_string(rotation.slot()));
  return settle(env, why) && why->empty();
}

// quads accepted in the clock before B and in the clock of B

bool test_commit_at_b(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.axil.b_ready_rate = 1.0;

  Rotation rotation(env, 560, 2, 32, 16, 1, kCopies);
  if (!rotation.start(env)) return settle(env, why);
  std::vector<Surface> fillers = filler_surfaces(env, 570, 7);
  if (!env.ok()) return settle(env, why);
  Crossings crossings;
  watch(env, &crossings, {rotation.slot()});

  // Ports 0 to 3 stream the slot from their descriptor caches. Ports 4 and 5 evict it and
  // stream it from the clock its VERSION write is taken. Ports 6 and 7 evict it and offer one
  // quad in the clock bvalid is first seen, before the edge that decides the handshake.
  const std::vector<int> cached = {0, 1, 2, 3};
  const std::vector<int> streaming = {4, 5};
  const std::vector<int> aimed = {6, 7};
  auto stream = [&] { keep_queued(env, cached, [&] { return lane_quad(env, rotation.surface()); }, kQueueDepth); };

  uint32_t rounds = 24;
  for (uint32_t round = 0; round < rounds && env.ok(); round++) {
    evict(env, fillers, {4, 5, 6, 7});
    while (env.ok() && ports_busy(env, {4, 5, 6, 7})) {
      stream();
      env.step();
    }
    for (int i = 0; i < 100 && env.ok(); i++) {
      stream();
      env.step();
    }

    rotation.advance(env);
    bool answered = false;
    while (env.ok() && !env.axil.idle()) {
      stream();
      bool version_write = env.axil.write_busy && env.axil.write_op.addr == rotation.version_address();
      if (version_write && !env.axil.b_seen) {
        keep_queued(env, streaming, [&] { return lane_quad(env, rotation.surface()); }, 1);
        if (env.dut()->s_axil_bvalid && !answered) {
          answered = true;
          for (int k : aimed) {
            if (env.port[k].offering) continue;
            env.port[k].offering = true;
            env.port[k].offer.quad = lane_quad(env, rotation.surface());
            env.port[k].offer.tag = 0;
          }
        }
      }
      env.step();
    }
    for (int k : streaming) env.port[k].queue.clear();
  }
  for (auto& client : env.port) client.queue.clear();
  if (!settled_drain(env, why)) return false;

  crossings.print(std::to_string(rounds) + " commits");
  uint64_t before_missing = crossings.before_b[4] + crossings.before_b[5];
  uint64_t at_missing = crossings.at_b[4] + crossings.at_b[5] + crossings.at_b[6] + crossings.at_b[7];
  std::printf("ports 4 to 7: %llu accepted the clock before B, %llu at B (%llu aimed)\n",
              static_cast<unsigned long long>(before_missing), static_cast<unsigned long long>(at_missing),
              static_cast<unsigned long long>(crossings.at_b[6] + crossings.at_b[7]));
  expect(crossings.total_before_b() >= rounds && crossings.total_at_b() >= rounds,
         "too few quads accepted in the clock before B or at B", why);
  expect(before_missing >= rounds / 2 && crossings.at_b[6] + crossings.at_b[7] >= rounds,
         "too few quads that missed the descriptor cache met B", why);
  return settle(env, why) && why->empty();
}

// A quad held before its tag stage while its slot goes through a whole version wrap, back to
// the version it took but with a compressed layout of the same base.

bool test_commit_wrap_held(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  const int held_port = 7;
  const std::vector<int> readers = {0, 1, 2, 3};

  // Both version 5 descriptors share base and metadata and differ in the clear value, so the
  // constant tiles, most of the surface, decode differently under each.
  const uint32_t version = 5;
  Surface first = compressed_surface(env, 700, 32, 16, 3);
  encode_tiles(env, first, {0, 0, 0, 2});
  first.descriptor.version = version;
  Surface reused = first;
  reused.descriptor.clear = ~first.descriptor.clear;
  Surface filler = env.make_surface(701, 2, 16, 8, 4);
  if (!env.commit(filler.slot, filler.descriptor, true)) return settle(env, why);
  if (!env.commit(first.slot, first.descriptor, true)) return settle(env, why);
  Crossings crossings;
  watch(env, &crossings, {first.slot});

  // lines of the first version 5 resident in the L2
  for (int k : readers) read_all(env, first, k);
  if (!settled_drain(env, why)) return false;

  env.port[held_port].ready_rate = 0.0;
  for (int i = 0; i < kReorderFill; i++) env.issue(held_port, env.bilinear(filler, env.below(16), env.below(8)));
  for (int i = 0; i < kHeldQuads / 8; i++) read_all(env, first, held_port);
  if (!wait_stalled(env, held_port, nullptr)) return settle(env, why);
  int held = held_before_tags(env, held_port, first.slot, 0);
  std::printf("%d quads of slot %u under version %u wait behind a full reorder queue\n", held, first.slot, version);
  if (!expect(held > 0, "no quad of the slot waits behind the full reorder queue", why)) {
    env.port[held_port].ready_rate = 1.0;
    env.drain();
    return false;
  }

  // 255 bumps, then version 5 again with the new clear value
  Descriptor bumped = first.descriptor;
  for (int i = 1; i < 256; i++) {
    bumped.version = (version + i) & 0xFF;
    env.queue_commit(first.slot, bumped);
  }
  if (!env.run([&env] { return env.axil.idle(); }, 100000, "version bumps")) return settle(env, why);
  uint64_t written = env.now();
  if (!env.commit(reused.slot, reused.descriptor)) return settle(env, why);
  std::printf("return to version %u with the new clear value answered %llu clocks after the bumps\n", version,
              static_cast<unsigned long long>(env.now() - written));

  // New lines of the reused version in the L2 for the upper tile row only. The lower row is
  // read by other ports as the held quads go, so their misses could merge with those reads or
  // install their own data as lines of the reused version.
  for (int k : readers) read_rows(env, reused, k, 0, 8);
  if (!env.run([&] { return !ports_busy(env, readers) && memories_idle(env); }, 100000, "reads of the new layout")) {
    return settle(env, why);
  }
  for (int k : {4, 5, 6}) read_rows(env, reused, k, 8, reused.height);
  env.port[held_port].ready_rate = 1.0;
  if (!settled_drain(env, why)) return false;

  // no line of the held quads was left behind as a line of the reused version
  for (int k = 0; k < kPorts; k++) read_all(env, reused, k);
  if (!settled_drain(env, why)) return false;

  crossings.print("slot " + std::to_string(first.slot));
  expect(crossings.deepest >= 256, "no held quad was answered after the whole wrap", why);
  return settle(env, why) && why->empty();
}

}  // namespace top
