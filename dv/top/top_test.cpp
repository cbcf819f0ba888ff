#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <string>

#include "results.h"
#include "top_env.h"
#include "top_tests.h"
#include "upscaler.h"

namespace top {

bool settle(TopEnv& env, std::string* why) {
  if (env.ok()) return true;
  *why = env.error;
  return false;
}

bool expect(bool condition, const std::string& what, std::string* why) {
  if (!condition && why->empty()) *why = what;
  return condition;
}

uint32_t read_errors(TopEnv& env) {
  uint32_t value = 0;
  env.read_reg(reg::kErrStatus, &value);
  return value;
}

// lanes at four different sectors of one tile row band, so a few quads cover a surface
void sweep(TopEnv& env, const Surface& surface, const std::vector<int>& ports, double fraction = 1.0) {
  uint32_t texels_per_half = 16 >> surface.descriptor.texel;
  uint32_t columns = (surface.width + texels_per_half - 1) / texels_per_half;
  uint32_t rows = (surface.height + 3) / 4;
  std::vector<std::pair<uint32_t, uint32_t>> sectors;
  for (uint32_t row = 0; row < rows; row++) {
    for (uint32_t column = 0; column < columns; column++) sectors.push_back({column, row});
  }
  size_t next = 0;
  for (size_t first = 0; first < sectors.size(); first += kLanes) {
    if (fraction < 1.0 && !env.chance(fraction)) continue;
    Quad quad;
    quad.slot = surface.slot;
    for (int lane = 0; lane < kLanes && first + lane < sectors.size(); lane++) {
      quad.lane_valid |= 1 << lane;
      quad.x[lane] = static_cast<uint16_t>(sectors[first + lane].first * texels_per_half + env.below(texels_per_half));
      quad.y[lane] = static_cast<uint16_t>(sectors[first + lane].second * 4 + env.below(4));
    }
    env.issue(ports[next++ % ports.size()], quad);
  }
}

Quad random_quad(TopEnv& env, const std::vector<Surface>& surfaces) {
  const Surface& surface = surfaces[env.below(surfaces.size())];
  uint32_t pick = env.below(100);
  if (pick < 55) return env.bilinear(surface, env.below(surface.width), env.below(surface.height));
  if (pick < 97) return env.scattered(surface);
  Quad quad = env.scattered(surface);
  quad.lane_valid = 0;
  return quad;
}

// legal settings, written under traffic
void queue_random_config(TopEnv& env) {
  int context = static_cast<int>(env.below(kNumContexts));
  switch (env.below(7)) {
    case 0: {
      uint32_t mode = env.below(3);
      env.queue_write(reg::kControl, mode | env.below(8) << 4 | env.below(8) << 8);
      break;
    }
    case 1:
      env.queue_write(reg::context(context, reg::kWayMask), env.chance(0.1) ? 0 : env.random_word() & 0xFFFF);
      break;
    case 2:
      env.queue_write(reg::context(context, reg::kWeight), 1 + env.below(15));
      break;
    case 3:
      env.queue_write(reg::context(context, reg::kQuota), 2 + env.below(63));
      break;
    case 4:
      env.queue_write(reg::context(context, reg::kFloor), env.below(9));
      break;
    case 5:
      env.queue_write(reg::context(context, reg::kTbRate), 64 + env.below(193));
      env.queue_write(reg::context(context, reg::kTbDepth), 16 + env.below(1024));
      break;
    default:
      env.queue_write(reg::kBeatCap, 16 + env.below(497));
      break;
  }
}

// smoke

bool test_smoke(TopEnv& env, const Options&, std::string* why) {
  if (!env.start(6, true)) return settle(env, why);
  std::printf("init walk %llu clocks\n", static_cast<unsigned long long>(env.init_clock - env.release_clock));

  Surface surface = env.make_surface(5, 2, 64, 64, 0);
  if (!env.commit(surface.slot, surface.descriptor, true)) return settle(env, why);
  for (int i = 0; i < 12; i++) {
    Quad quad = i % 3 == 0 ? env.bilinear(surface, env.below(64), env.below(64)) : env.scattered(surface);
    env.issue(0, quad);
  }
  if (!env.drain()) return settle(env, why);

  uint32_t errors = read_errors(env);
  expect(errors & (1u << kErrSlotDisabled), "ERR_STATUS.SLOT_DISABLED not set by the quads held during init", why);
  expect((errors & ~((1u << kErrSlotDisabled) | (1u << kErrConfig))) == 0, "ERR_STATUS " + hex(errors), why);
  return settle(env, why) && why->empty();
}

// registers

bool test_registers(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.axil.b_ready_rate = 0.5;
  env.axil.r_ready_rate = 0.5;

  std::vector<uint32_t> addresses = {reg::kId, reg::kControl, reg::kErrIrqEn, reg::kBeatCap, reg::kScrubRate};
  for (int c = 0; c < kNumContexts; c++) {
    for (uint32_t offset = 0; offset < 32; offset += 4) addresses.push_back(reg::context(c, offset));
  }
  for (int s : {0, 3, 4, 1023}) {
    for (int word = 0; word < kSlotWords; word++) addresses.push_back(reg::slot(s, word));
  }
  std::vector<uint32_t> unmapped = {0x0028, 0x00FC, 0x0200, 0x0FFC, 0x1200, 0x1204, 0x2000, 0x4000, 0x7FFC};

  // reset values
  uint32_t status = 0;
  env.read_reg(reg::kStatus, &status);
  expect(status & 1, "STATUS.INIT_DONE reads 0 after the init walk", why);
  for (uint32_t address : addresses) env.queue_read(address);
  for (int c = 0; c < kNumContexts; c++) {
    for (int counter = 0; counter < kNumStats; counter++) {
      for (int half = 0; half < 2; half++) {
        env.queue_read(reg::stat(c, counter) + 4 * half, true, [why, c, counter](uint32_t, uint32_t value) {
          expect(value == 0, "statistics counter " + std::to_string(counter) + " of context " +
                                 std::to_string(c) + " not zero after reset", why);
        });
      }
    }
  }
  for (uint32_t address : unmapped) env.queue_read(address);
  if (!env.drain()) return settle(env, why);

  // range rules
  struct Write {
    uint32_t address;
    uint32_t data;
  };
  std::vector<Write> writes = {
      {reg::kControl, 3},         {reg::kControl, 0x512},      {reg::kBeatCap, 7},           {reg::kBeatCap, 513},
      {reg::kBeatCap, 8},         {reg::kBeatCap, 512},        {reg::kScrubRate, 0},         {reg::kScrubRate, 257},
      {reg::kScrubRate, 256},     {reg::kScrubRate, 1},        {reg::kErrIrqEn, 0xFFFFFFFF}, {reg::kErrIrqEn, 0},
      {reg::context(1, reg::kWeight), 0},   {reg::context(1, reg::kWeight), 15},
      {reg::context(2, reg::kQuota), 0},    {reg::context(2, reg::kQuota), 65},
      {reg::context(2, reg::kQuota), 1},    {reg::context(2, reg::kFloor), 2},
      {reg::context(2, reg::kQuota), 64},   {reg::context(2, reg::kFloor), 30},
      {reg::context(3, reg::kFloor), 30},   {reg::context(4, reg::kFloor), 2},
      {reg::context(2, reg::kQuota), 29},   {reg::context(2, reg::kFloor), 0},
      {reg::context(3, reg::kFloor), 0},    {reg::context(5, reg::kTbRate), 0},
      {reg::context(5, reg::kTbRate), 257}, {reg::context(5, reg::kTbRate), 1},
      {reg::context(6, reg::kTbDepth), 7},  {reg::context(6, reg::kTbDepth), 65535},
      {reg::context(7, reg::kXlate), 0x5FFF}, {reg::context(7, reg::kXlateHi), 0x105},
      {reg::kXlateInval, 0x1FF},            {reg::kXlateFault, 0xFFFFFFFF},
      {reg::stat(0, 0), 1},                 {reg::stat(3, kFillBytes) + 4, 1},
      {reg::kBeatCap, 256},                 {reg::kScrubRate, 16},
  };
  for (const Write& write : writes) env.queue_write(write.address, write.data);
  for (uint32_t address : unmapped) env.queue_write(address, env.random_word());
  if (!env.drain()) return settle(env, why);
  for (uint32_t address : addresses) env.queue_read(address);
  if (!env.drain()) return settle(env, why);

  // error status and interrupt
  uint32_t errors = read_errors(env);
  expect(errors == (1u << kErrConfig), "ERR_STATUS " + hex(errors) + " after SLVERR accesses, expected CONFIG alone", why);
  env.idle_clocks(10);
  expect(!env.dut()->irq, "irq high with ERR_IRQ_EN clear", why);
  env.write_reg(reg::kErrIrqEn, 1u << kErrConfig);
  env.idle_clocks(10);
  expect(env.dut()->irq, "irq low with ERR_STATUS.CONFIG and its enable set", why);
  env.write_reg(reg::kErrStatus, 1u << kErrConfig);
  env.idle_clocks(10);
  errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors) + " after clearing", why);
  expect(!env.dut()->irq, "irq high after ERR_STATUS was cleared", why);

  // staging and commit
  uint32_t resp = 0;
  env.write_reg(reg::slot(3, kWordBaseLo), 0x12345000);
  env.write_reg(reg::slot(3, kWordPitch), 0x0004, 0x1);
  env.write_reg(reg::slot(3, kWordClear), 0xAABBCCDD, 0x6);
  env.write_reg(reg::slot(4, kWordPitch), 7, 0xF, &resp);
  expect(resp == 2, "staged write to a second slot answered OKAY", why);
  env.write_reg(reg::slot(4, kWordVersion), 9);
  env.write_reg(reg::slot(3, kWordFormat), 0x215);
  for (int word = 0; word < kSlotWords; word++) {
    env.queue_read(reg::slot(3, word));
    env.queue_read(reg::slot(4, word));
  }
  if (!env.drain()) return settle(env, why);
  env.write_reg(reg::slot(3, kWordVersion), 0x77, 0xE);
  env.write_reg(reg::slot(4, kWordPitch), 7, 0xF, &resp);
  expect(resp == 0, "staged write refused after the owning slot committed", why);
  env.write_reg(reg::slot(4, kWordVersion), 0x10A);
  for (int word = 0; word < kSlotWords; word++) {
    env.queue_read(reg::slot(3, word));
    env.queue_read(reg::slot(4, word));
  }
  if (!env.drain()) return settle(env, why);

  // random accesses against the register model, versions kept increasing
  std::vector<uint32_t> targets = addresses;
  targets.insert(targets.end(), unmapped.begin(), unmapped.end());
  for (int i = 0; i < 400 && env.ok(); i++) {
    uint32_t address = targets[env.below(targets.size())];
    if (env.chance(0.4)) {
      env.queue_read(address);
      continue;
    }
    uint32_t data = env.random_word();
    uint32_t strobe = env.chance(0.6) ? 0xF : env.below(16);
    if (address >= reg::kSlotBase && ((address >> 2) & 7) == kWordVersion) {
      int s = (address - reg::kSlotBase) / 32;
      data = ((env.registers.committed(s).version + 1) & 0xFF) | (data & ~0xFFu);
      strobe |= 1;
    } else if (address < reg::kSlotBase) {
      strobe = 0xF;
      if (address == reg::kBeatCap) data = 8 + env.below(505);
      if (address == reg::kScrubRate) data = env.below(300);
      if (address == reg::kControl) data &= 0x773;
    }
    env.queue_write(address, data, strobe);
    if (!env.drain()) break;
  }
  if (!env.drain()) return settle(env, why);
  for (uint32_t address : addresses) env.queue_read(address);
  if (!env.drain()) return settle(env, why);
  env.write_reg(reg::kErrStatus, 0x7F);
  return settle(env, why) && why->empty();
}

// three profiles by seed: moderate, heavy backpressure, and surfaces far larger than an L1
int set_random_profile(TopEnv& env, uint64_t seed) {
  int profile = static_cast<int>(seed % 3);
  env.set_backpressure(0.75, 0.7);
  if (profile == 1) {
    env.set_backpressure(0.95, 0.3);
    env.set_memory(100, 300, 0.3, 0.5);
    env.axil.b_ready_rate = env.axil.r_ready_rate = 0.3;
  }
  return profile;
}

// runs the issued quads to the end while the first surface is swapped with its twin, by base and
// metadata base under a new version, and random configuration is written
bool swap_under_traffic(TopEnv& env, const Surface& first, const Surface& twin) {
  bool swapped = false;
  Descriptor current = first.descriptor;
  uint64_t commits = 0;
  while (env.ok()) {
    bool busy = false;
    for (const auto& client : env.port) busy |= client.busy();
    if (!busy) break;
    if (env.axil.idle() && env.chance(0.01)) {
      if (env.chance(0.3)) {
        swapped = !swapped;
        current.base = swapped ? twin.descriptor.base : first.descriptor.base;
        current.meta = swapped ? twin.descriptor.meta : first.descriptor.meta;
        current.version = (current.version + 1) & 0xFF;
        env.queue_commit(first.slot, current);
        commits++;
      } else {
        queue_random_config(env);
      }
    }
    env.step();
  }
  if (!env.drain()) return false;
  std::printf("%llu quads, %llu descriptor commits under traffic\n",
              static_cast<unsigned long long>(env.total_answered()), static_cast<unsigned long long>(commits));
  return true;
}

// random traffic

bool test_random(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start(6, true)) return settle(env, why);

  int profile = set_random_profile(env, options.seed);
  uint32_t largest = profile == 2 ? 512 : 160;

  uint32_t disabled_slot = 1 + 37 * 1;
  std::vector<Surface> surfaces;
  std::set<uint32_t> slots = {disabled_slot};
  for (int i = 0; i < 6; i++) {
    uint32_t slot;
    do {
      slot = 2 + env.below(kNumSlots - 2);
    } while (slots.count(slot));
    slots.insert(slot);
    uint32_t texel = i < 4 ? i : env.below(4);
    uint32_t width = 16 + env.below(i == 5 ? largest : 160);
    uint32_t height = 8 + env.below(i == 5 ? largest / 2 : 96);
    surfaces.push_back(env.make_surface(slot, texel, width, height, env.below(kNumContexts)));
    if (!env.commit(slot, surfaces.back().descriptor, true)) return settle(env, why);
  }
  // a second copy of the first surface, swapped in by base under traffic
  Surface twin = env.copy_layout(surfaces[0]);

  uint32_t per_port = static_cast<uint32_t>(std::min<uint64_t>(options.quads, 1500));
  for (int k = 0; k < kPorts; k++) {
    for (uint32_t i = 0; i < per_port; i++) {
      Quad quad = random_quad(env, surfaces);
      if (env.chance(0.01)) quad.slot = disabled_slot;
      env.issue(k, quad);
    }
  }

  if (!swap_under_traffic(env, surfaces[0], twin)) return settle(env, why);

  uint32_t errors = read_errors(env);
  uint32_t allowed = (1u << kErrSlotDisabled) | (1u << kErrConfig);
  expect((errors & ~allowed) == 0, "ERR_STATUS " + hex(errors) + " without a decode or read error injected", why);
  return settle(env, why) && why->empty();
}

// errors

bool test_errors(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  auto reads = [&env] {
    uint64_t total = 0;
    for (auto& model : env.memories) total += model->reads_issued();
    return total;
  };

  // disabled slot and bad format, answered without memory reads
  Surface raw = env.make_surface(100, 2, 64, 32, 3);
  Descriptor disabled = raw.descriptor;
  disabled.enable = false;
  env.commit(100, disabled, true);
  Descriptor bad = raw.descriptor;
  bad.compressed = true;
  bad.meta = env.allocate(4096);
  env.add_region(bad.meta, 4096, 3, TopEnv::kMetadata);
  for (uint32_t texel : {0u, 1u, 3u}) {
    bad.texel = texel;
    uint32_t slot = 101 + texel;
    env.commit(slot, bad, true);
    for (int i = 0; i < 6; i++) {
      Quad quad = env.scattered(raw);
      quad.slot = slot;
      env.issue(i % kPorts, quad);
    }
  }
  for (int i = 0; i < 16; i++) {
    Quad quad = env.scattered(raw);
    quad.slot = 100;
    env.issue(i % 2, quad);
  }
  uint64_t before = reads();
  if (!env.drain()) return settle(env, why);
  expect(reads() == before, "a lane with a descriptor error caused a memory read", why);
  uint32_t errors = read_errors(env);
  expect(errors == ((1u << kErrSlotDisabled) | (1u << kErrBadFormat)),
         "ERR_STATUS " + hex(errors) + " after disabled-slot and bad-format lanes", why);
  env.write_reg(reg::kErrStatus, 0x3F);

  // read errors on merged targets: every sector of one tile from four ports at once
  raw.slot = 110;
  env.commit(110, raw.descriptor, true);
  struct Case {
    uint32_t tile_x;
    uint32_t tile_y;
    uint32_t resp;
    int beat;
  };
  std::vector<Case> cases = {{1, 0, kRespSlvErr, 6}, {2, 1, kRespDecErr, 0}, {5, 2, kRespSlvErr, 3}, {6, 3, kRespDecErr, 7}};
  std::map<uint64_t, int> tile_reads;
  std::map<int, std::vector<std::pair<Quad, QuadResponse>>> answers;
  std::map<int, std::vector<Quad>> asked;
  for (auto& model : env.memories) {
    auto previous = model->on_issue;
    model->on_issue = [previous, &tile_reads](const AxiReadRecord& read) {
      previous(read);
      tile_reads[read.addr & ~uint64_t(0xFF)]++;
    };
  }
  env.on_answer = [&answers](int, const Pending& pending, const QuadResponse& response, uint64_t) {
    if (pending.tag > 0) answers[pending.tag].push_back({pending.quad, response});
  };
  env.set_backpressure(1.0, 1.0);
  for (size_t c = 0; c < cases.size(); c++) {
    const Case& item = cases[c];
    uint64_t tile = raw.descriptor.base + tile_offset(raw.descriptor, item.tile_x, item.tile_y);
    AxiErrorRule rule;
    rule.first = tile + uint64_t(item.beat) * kBeatBytes;
    rule.last = rule.first + kBeatBytes - 1;
    rule.resp = item.resp;
    rule.count = 1;
    for (auto& model : env.memories) model->add_error(rule);
    for (int k = 0; k < 4; k++) {
      Quad quad;
      quad.slot = 110;
      quad.lane_valid = 0xF;
      for (int lane = 0; lane < kLanes; lane++) {
        uint32_t sector = (k + lane) & 3;
        quad.x[lane] = static_cast<uint16_t>(item.tile_x * 8 + (sector & 1) * 4 + env.below(4));
        quad.y[lane] = static_cast<uint16_t>(item.tile_y * 8 + (sector >> 1) * 4 + env.below(4));
      }
      env.issue(k, quad, int(c) + 1);
      asked[int(c) + 1].push_back(quad);
    }
  }
  if (!env.drain()) return settle(env, why);
  for (auto& model : env.memories) model->clear_errors();

  // a sector that holds the failing beat cannot have been answered before the error
  for (size_t c = 0; c < cases.size(); c++) {
    const Case& item = cases[c];
    uint64_t tile = raw.descriptor.base + tile_offset(raw.descriptor, item.tile_x, item.tile_y);
    // the four quads meet in the MSHR of one slice, so a second read means a lost merge
    if (!expect(tile_reads[tile] == 1,
                "tile " + hex(tile) + " read " + std::to_string(tile_reads[tile]) +
                    " times, the misses of four L1s on one tile merge into one read",
                why)) {
      continue;
    }
    uint32_t failing_sector = uint32_t(item.beat) / 2;
    for (const auto& answer : answers[int(c) + 1]) {
      const Quad& quad = answer.first;
      const QuadResponse& response = answer.second;
      for (int lane = 0; lane < kLanes; lane++) {
        Location where = locate(raw.descriptor, quad.x[lane], quad.y[lane]);
        uint32_t sector = where.line * 2 + where.half;
        bool must_fail = sector >= failing_sector;
        expect(!must_fail || ((response.lane_error >> lane) & 1),
               "tile " + hex(tile) + " sector " + std::to_string(sector) + " answered with data although beat " +
                   std::to_string(item.beat) + " of its only read failed",
               why);
      }
    }
  }
  errors = read_errors(env);
  expect(errors == (1u << kErrRead), "ERR_STATUS " + hex(errors) + " after data read errors, expected READ", why);
  env.write_reg(reg::kErrIrqEn, 1u << kErrRead);
  env.idle_clocks(10);
  expect(env.dut()->irq, "irq low with ERR_STATUS.READ enabled", why);
  env.write_reg(reg::kErrStatus, 0x3F);
  env.idle_clocks(10);
  expect(!env.dut()->irq, "irq still high after ERR_STATUS was cleared", why);

  // the failed tiles are fetched again
  env.on_answer = nullptr;
  for (size_t c = 0; c < cases.size(); c++) {
    for (const Quad& quad : asked[int(c) + 1]) env.issue(4 + int(c), quad);
  }
  if (!env.drain()) return settle(env, why);

  // random errors under random traffic, then a clean sweep of everything
  env.set_backpressure(0.8, 0.7);
  std::vector<Surface> surfaces = {env.make_surface(120, 2, 96, 48, 1), env.make_surface(121, 0, 128, 32, 2)};
  for (const auto& surface : surfaces) env.commit(surface.slot, surface.descriptor, true);
  for (auto& model : env.memories) model->config.error_rate = 0.05;
  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 250; i++) env.issue(k, random_quad(env, surfaces));
  }
  if (!env.drain()) return settle(env, why);
  std::printf("random phase: %llu lane errors while their failing read was in flight, %llu after it and before a later error of the port and line\n",
              static_cast<unsigned long long>(env.reference.errors_in_flight()),
              static_cast<unsigned long long>(env.reference.errors_before_fill()));
  for (auto& model : env.memories) model->config.error_rate = 0;
  for (const auto& surface : surfaces) sweep(env, surface, {0, 1, 2, 3, 4, 5, 6, 7});
  if (!env.drain()) return settle(env, why);
  errors = read_errors(env);
  expect((errors & ~(1u << kErrRead)) == 0, "ERR_STATUS " + hex(errors) + " after random read errors", why);
  return settle(env, why) && why->empty();
}

// reset in mid-traffic

bool test_reset(TopEnv& env, const Options&, std::string* why) {
  for (int round = 0; round < 3 && env.ok(); round++) {
    if (!env.start(4 + round, round > 0)) return settle(env, why);
    env.retire_regions();
    std::printf("round %d: init walk %llu clocks\n", round,
                static_cast<unsigned long long>(env.init_clock - env.release_clock));
    if (round > 0) {
      // registers written before the reset read back as reset values
      for (uint32_t address : {reg::kBeatCap, reg::kControl, uint32_t(reg::context(2, reg::kWeight))}) {
        env.queue_read(address);
      }
    }
    env.set_backpressure(0.8, 0.6);
    std::vector<Surface> surfaces;
    for (int i = 0; i < 3; i++) {
      surfaces.push_back(env.make_surface(300 + i, env.below(4), 64 + env.below(64), 32, i));
      env.queue_commit(surfaces.back().slot, surfaces.back().descriptor, true);
    }
    env.queue_write(reg::kBeatCap, 64);
    env.queue_write(reg::kControl, 1);
    env.queue_write(reg::context(2, reg::kWeight), 9);
    if (!env.run([&env] { return env.axil.idle(); }, 20000, "configuration")) return settle(env, why);
    for (int k = 0; k < kPorts; k++) {
      for (int i = 0; i < 300; i++) env.issue(k, random_quad(env, surfaces));
    }

    // let misses pile up, then reset with reads, responses and a commit in flight
    uint64_t wait = 400 + env.below(800);
    for (uint64_t i = 0; i < wait && env.ok(); i++) {
      if (i == wait / 2) env.queue_commit(surfaces[0].slot, surfaces[0].descriptor, true);
      env.step();
    }
    uint32_t outstanding = 0;
    for (auto& model : env.memories) outstanding += model->outstanding_beats();
    std::printf("round %d: reset with %llu quads answered and %u beats outstanding\n", round,
                static_cast<unsigned long long>(env.total_answered()), outstanding);
    if (!env.ok()) return settle(env, why);
  }

  // a reset inside the init walk
  uint64_t walk = env.init_clock - env.release_clock;
  env.begin_reset();
  env.idle_clocks(3);
  env.release(false);
  for (uint64_t i = 0; i < walk / 2 && !env.initialized() && env.ok(); i++) env.step();
  if (!env.start(5, true)) return settle(env, why);
  env.retire_regions();

  std::vector<Surface> surfaces;
  for (int i = 0; i < 2; i++) {
    surfaces.push_back(env.make_surface(310 + i, 2, 64, 32, i));
    env.commit(surfaces.back().slot, surfaces.back().descriptor, true);
  }
  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 150; i++) env.issue(k, random_quad(env, surfaces));
  }
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

// versions

bool test_versions(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  std::vector<int> all = {0, 1, 2, 3, 4, 5, 6, 7};

  // bumps between passes, with and without new contents
  Surface surface = env.make_surface(200, 2, 64, 32, 1);
  surface.descriptor.version = 1;
  env.commit(200, surface.descriptor, true);
  sweep(env, surface, all);
  for (int round = 0; round < 24 && env.ok(); round++) {
    if (!env.drain()) break;
    if (round % 3 != 2) env.fill_random(surface);
    surface.descriptor.version++;
    env.commit(200, surface.descriptor);
    sweep(env, surface, all, round % 2 ? 1.0 : 0.4);
  }
  if (!env.drain()) return settle(env, why);

  // commits racing traffic: the slot flips between two bases
  Surface first = env.make_surface(201, 2, 48, 24, 2);
  Surface second = env.copy_layout(first);
  Descriptor flip = first.descriptor;
  flip.version = 40;
  env.commit(201, flip, true);
  env.set_backpressure(1.0, 0.9);
  std::vector<uint64_t> b_clocks;
  env.on_b = [&b_clocks](const AxilOp& op, uint64_t clock) {
    if (op.addr == reg::slot(201, kWordVersion)) b_clocks.push_back(clock);
  };
  std::vector<uint64_t> accepted;
  env.on_answer = [&accepted](int, const Pending& pending, const QuadResponse&, uint64_t) {
    if (pending.quad.slot == 201) accepted.push_back(pending.accepted);
  };

  // rounds of traffic until enough quads have met a commit, because the flips are drawn at random
  int flips = 0;
  int near = 0;
  bool drained = true;
  for (int round = 0; round < 4 && drained && (b_clocks.size() < 10 || near < 50); round++) {
    for (int k = 0; k < 4; k++) {
      for (int i = 0; i < 1200; i++) env.issue(k, env.bilinear(first, env.below(48), env.below(24)));
    }
    int round_flips = 0;
    while (env.ok() && (env.port[0].busy() || env.port[1].busy() || env.port[2].busy() || env.port[3].busy())) {
      if (env.axil.idle() && round_flips < 30 && env.chance(0.02)) {
        flip.base = (flips % 2 == 0) ? second.descriptor.base : first.descriptor.base;
        flip.version++;
        env.queue_commit(201, flip);
        flips++;
        round_flips++;
      }
      env.step();
    }
    drained = env.drain();
    near = 0;
    for (uint64_t clock : accepted) {
      for (uint64_t b : b_clocks) near += clock + 4 >= b && clock <= b + 4;
    }
  }
  env.on_b = nullptr;
  env.on_answer = nullptr;
  if (!drained) return settle(env, why);
  std::printf("%d commits raced traffic on slot 201, %d quads accepted within 4 clocks of their B\n", flips, near);
  expect(b_clocks.size() >= 10 && near >= 50, "too few quads met a commit", why);

  // an old fill still on its way when the next version is committed
  env.set_memory(100, 300, 0.7, 0.25);
  env.set_backpressure(1.0, 1.0);
  Surface racing = env.make_surface(202, 2, 64, 32, 3);
  racing.descriptor.version = 77;
  env.commit(202, racing.descriptor, true);
  for (uint32_t tile = 0; tile < 12 && env.ok(); tile++) {
    uint32_t tile_x = tile % 8;
    uint32_t tile_y = tile / 8;
    env.issue(0, env.bilinear(racing, tile_x * 8 + 1, tile_y * 8 + 1));
    if (!env.run([&env] { return !env.port[0].busy(); }, 20000, "first line")) break;
    for (uint32_t y = tile_y * 8; y < tile_y * 8 + 8; y++) {
      for (uint32_t x = tile_x * 8; x < tile_x * 8 + 8; x++) write_texel(env.memory, racing.descriptor, x, y, env.random_word());
    }
    racing.descriptor.version++;
    env.commit(202, racing.descriptor);
    env.issue(1, env.bilinear(racing, tile_x * 8 + 2, tile_y * 8 + 5));
    env.issue(2, env.bilinear(racing, tile_x * 8 + 1, tile_y * 8 + 1));
  }
  if (!env.drain()) return settle(env, why);

  // sibling line resident, or in flight, under another version
  Surface sibling = env.make_surface(203, 2, 64, 32, 4);
  sibling.descriptor.version = 5;
  env.commit(203, sibling.descriptor, true);
  for (uint32_t tile = 0; tile < 8 && env.ok(); tile++) {
    uint32_t tile_x = tile;
    uint32_t tile_y = tile % 4;
    env.issue(3, env.bilinear(sibling, tile_x * 8 + 2, tile_y * 8 + 1));
    if (!env.drain()) break;
    for (uint32_t y = tile_y * 8; y < tile_y * 8 + 8; y++) {
      for (uint32_t x = tile_x * 8; x < tile_x * 8 + 8; x++) write_texel(env.memory, sibling.descriptor, x, y, env.random_word());
    }
    sibling.descriptor.version++;
    env.commit(203, sibling.descriptor);
    env.issue(4, env.bilinear(sibling, tile_x * 8 + 2, tile_y * 8 + 5));
    if (!env.drain()) break;
    env.issue(5, env.bilinear(sibling, tile_x * 8 + 2, tile_y * 8 + 1));
    if (!env.drain()) break;

    // in flight: the line is requested, then the version moves on without new contents
    env.issue(6, env.bilinear(sibling, tile_x * 8 + 5, tile_y * 8 + 1));
    env.idle_clocks(20);
    sibling.descriptor.version++;
    env.queue_commit(203, sibling.descriptor);
    env.run([&env] { return env.axil.idle(); }, 20000, "commit");
    env.issue(7, env.bilinear(sibling, tile_x * 8 + 5, tile_y * 8 + 5));
    env.issue(7, env.bilinear(sibling, tile_x * 8 + 5, tile_y * 8 + 1));
  }
  if (!env.drain()) return settle(env, why);

  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors) + " after version tests", why);
  return settle(env, why) && why->empty();
}

// version wrap with old lines resident

bool test_wrap(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  std::vector<int> all = {0, 1, 2, 3, 4, 5, 6, 7};
  env.write_reg(reg::kScrubRate, 1);

  Surface surface = env.make_surface(220, 2, 32, 16, 1);
  surface.descriptor.version = 7;
  env.commit(220, surface.descriptor, true);
  sweep(env, surface, all);
  if (!env.drain()) return settle(env, why);

  // 255 bumps without new contents, none of which aliases
  for (int i = 0; i < 255; i++) {
    surface.descriptor.version = (surface.descriptor.version + 1) & 0xFF;
    env.queue_commit(220, surface.descriptor);
  }
  if (!env.drain()) return settle(env, why);

  // new contents under the version the resident lines were fetched under
  env.fill_random(surface);
  surface.descriptor.version = (surface.descriptor.version + 1) & 0xFF;
  env.queue_commit(220, surface.descriptor);
  bool held = false;
  uint64_t written = 0;
  uint64_t answered = 0;
  env.on_b = [&answered](const AxilOp& op, uint64_t clock) {
    if (op.addr == reg::slot(220, kWordVersion)) answered = clock;
  };
  uint64_t begin = env.now();
  while (env.ok() && !env.axil.idle()) {
    if (!written && env.axil.write_busy && env.axil.aw_done && env.axil.w_done) written = env.now();
    if (!env.axil.read_busy && env.axil.reads.empty()) {
      env.queue_read(reg::kStatus, true, [&held](uint32_t, uint32_t value) { held |= (value >> 1) & 1; });
    }
    if (env.now() - begin > 60000) {
      env.fail("aliasing version write not answered within 60000 clocks");
      break;
    }
    env.step();
  }
  env.on_b = nullptr;
  if (!env.ok()) return settle(env, why);
  std::printf("aliasing version write answered %llu clocks after it was written\n",
              static_cast<unsigned long long>(answered - written));
  expect(held, "STATUS.COMMIT_HELD never read 1 while the aliasing version write waited", why);
  expect(answered - written <= 10264 + 1024, "held version write answered after more than 10,264 clocks", why);

  sweep(env, surface, all);
  if (!env.drain()) return settle(env, why);
  return settle(env, why) && why->empty();
}

// upscaler

bool test_upscaler(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.9, 0.8);

  Upscaler upscaler(env, {6, 7}, 24, 16, 1);
  if (!upscaler.configure()) return settle(env, why);

  // other clients keep the slices busy meanwhile
  std::vector<Surface> others = {env.make_surface(710, 1, 96, 32, 4), env.make_surface(711, 3, 32, 32, 5)};
  for (const auto& surface : others) env.commit(surface.slot, surface.descriptor, true);

  for (int index = 0; index < 3 && env.ok(); index++) {
    for (int k = 0; k < 4; k++) {
      for (int i = 0; i < 200; i++) env.issue(k, random_quad(env, others));
    }
    if (!upscaler.frame(index)) break;
    std::printf("frame %d: source version %u, intermediate version %u\n", index, upscaler.source.descriptor.version,
                upscaler.middle.descriptor.version);
  }
  if (!env.drain()) return settle(env, why);
  std::printf("%llu upscaler quads, output checksum %016llx\n", static_cast<unsigned long long>(upscaler.quads),
              static_cast<unsigned long long>(upscaler.checksum));
  return settle(env, why) && why->empty();
}

// compression

Surface compressed_surface(TopEnv& env, uint32_t slot, uint32_t width, uint32_t height, uint32_t context) {
  Surface surface = env.make_surface(slot, 2, width, height, context);
  surface.descriptor.compressed = true;
  surface.descriptor.meta = env.allocate(4096);
  env.add_coded_surface(surface);
  return surface;
}

void print_coded_reads(const TopEnv& env) {
  const CodedReads& reads = env.coded_reads;
  std::printf("compressed tile reads: %llu at the code length, %llu raw, %llu whole behind a metadata read under "
              "the same ID, %llu whole behind a metadata line in flight\n",
              static_cast<unsigned long long>(reads.code_length), static_cast<unsigned long long>(reads.raw),
              static_cast<unsigned long long>(reads.own_line), static_cast<unsigned long long>(reads.line_in_flight));
}

// one tile of a chosen kind: 0 constant, 1 near-constant, 2 coded with random widths,
// 3 raw, 4 coded at the 224-byte boundary, 5 one width past it
void write_tile(TopEnv& env, const Surface& surface, uint32_t tile_x, uint32_t tile_y, int kind) {
  uint8_t raw[kTileBytes];
  uint32_t clear = surface.descriptor.clear;
  uint8_t width[4] = {0, 0, 0, 0};
  if (kind == 2) {
    for (auto& w : width) w = static_cast<uint8_t>(env.below(7));
  } else if (kind == 4) {
    uint8_t boundary[4] = {8, 8, 8, 3};
    std::memcpy(width, boundary, 4);
  } else if (kind == 5) {
    uint8_t boundary[4] = {8, 8, 8, 4};
    std::memcpy(width, boundary, 4);
  }
  uint8_t base[4];
  for (int c = 0; c < 4; c++) base[c] = static_cast<uint8_t>(env.below(257 - (1u << width[c])));
  for (int texel = 0; texel < kTileTexels; texel++) {
    for (int c = 0; c < 4; c++) {
      uint8_t value;
      switch (kind) {
        case 0:
          value = static_cast<uint8_t>(clear >> (8 * c));
          break;
        case 1:
          value = static_cast<uint8_t>((clear >> (8 * c)) ^ 0x5A);
          break;
        case 3:
          value = static_cast<uint8_t>(env.random_word());
          break;
        default: {
          uint32_t span = 1u << width[c];
          // the extremes appear once each, so the encoder needs exactly this width
          uint32_t residual = texel == c ? span - 1 : texel == c + 4 ? 0 : env.below(span);
          value = static_cast<uint8_t>(base[c] + residual);
          break;
        }
      }
      raw[4 * texel + c] = value;
    }
  }
  EncodedTile encoded = encode_tile(raw, clear, static_cast<uint8_t>(env.random_word()));
  write_encoded_tile(env.memory, surface.descriptor, tile_x, tile_y, encoded.code, encoded.payload);
}

bool test_compression(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  std::vector<int> all = {0, 1, 2, 3, 4, 5, 6, 7};
  env.set_backpressure(0.9, 0.8);

  Surface surface = compressed_surface(env, 400, 64, 32, 2);
  uint32_t tiles_x = 8;
  uint32_t tiles_y = 4;
  for (uint32_t ty = 0; ty < tiles_y; ty++) {
    for (uint32_t tx = 0; tx < tiles_x; tx++) write_tile(env, surface, tx, ty, int((tx + 3 * ty) % 6));
  }

  env.commit(400, surface.descriptor, true);
  sweep(env, surface, all);
  if (!env.drain()) return settle(env, why);
  sweep(env, surface, all);
  if (!env.drain()) return settle(env, why);

  // new codes under a new version
  for (uint32_t ty = 0; ty < tiles_y; ty++) {
    for (uint32_t tx = 0; tx < tiles_x; tx++) write_tile(env, surface, tx, ty, int(env.below(6)));
  }
  surface.descriptor.version++;
  env.commit(400, surface.descriptor);
  sweep(env, surface, all);
  for (int k = 0; k < kPorts; k++) {
    for (int i = 0; i < 100; i++) env.issue(k, env.bilinear(surface, env.below(64), env.below(32)));
  }
  if (!env.drain()) return settle(env, why);

  // Under a third version the left half is read first, so the codes of the right half are
  // resident when its tiles miss. A constant tile of the right half may then be read only if
  // its metadata line was read again, which a lookup that meets an install or sweep step does.
  for (uint32_t ty = 0; ty < tiles_y; ty++) {
    for (uint32_t tx = 0; tx < tiles_x; tx++) write_tile(env, surface, tx, ty, int((tx + ty) % 6));
  }
  surface.descriptor.version++;
  env.commit(400, surface.descriptor);
  auto read_tiles = [&](uint32_t first_x) {
    int next = 0;
    for (uint32_t ty = 0; ty < tiles_y; ty++) {
      for (uint32_t tx = first_x; tx < first_x + tiles_x / 2; tx++) {
        Quad quad;
        quad.slot = surface.slot;
        quad.lane_valid = 0xF;
        for (int lane = 0; lane < kLanes; lane++) {
          quad.x[lane] = static_cast<uint16_t>(tx * 8 + (lane & 1) * 4 + env.below(4));
          quad.y[lane] = static_cast<uint16_t>(ty * 8 + (lane >> 1) * 4 + env.below(4));
        }
        env.issue(next++ % kPorts, quad);
      }
    }
  };
  read_tiles(0);
  if (!env.drain()) return settle(env, why);
  uint64_t metadata_reads = 0;
  uint64_t constant_reads = 0;
  std::vector<std::function<void(const AxiReadRecord&)>> saved;
  for (auto& model : env.memories) {
    auto previous = model->on_issue;
    saved.push_back(previous);
    model->on_issue = [previous, &env, &surface, &metadata_reads, &constant_reads](const AxiReadRecord& read) {
      previous(read);
      const Descriptor& layout = surface.descriptor;
      if (read.addr >= layout.meta && read.addr < layout.meta + 4096) metadata_reads++;
      if (read.addr < layout.base || read.addr >= layout.base + surface.data_bytes()) return;
      if (read_meta_code(env.memory, layout, read.addr - layout.base) == kCodeConstant) constant_reads++;
    };
  }
  uint64_t code_length = env.coded_reads.code_length;
  read_tiles(tiles_x / 2);
  if (!env.drain()) return settle(env, why);
  for (size_t p = 0; p < env.memories.size(); p++) env.memories[p]->on_issue = saved[p];
  std::printf("resident codes: %llu reads at the code length, %llu constant tile reads, %llu metadata reads\n",
              static_cast<unsigned long long>(env.coded_reads.code_length - code_length),
              static_cast<unsigned long long>(constant_reads), static_cast<unsigned long long>(metadata_reads));
  expect(constant_reads == 0 || metadata_reads > 0,
         std::to_string(constant_reads) + " reads of constant tiles whose codes were resident", why);
  expect(env.coded_reads.code_length > code_length, "no coded tile was read at its code length", why);

  print_coded_reads(env);
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors) + " after valid compressed tiles", why);
  return settle(env, why) && why->empty();
}

bool test_compression_errors(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  std::vector<int> all = {0, 1, 2, 3};
  env.set_backpressure(1.0, 1.0);

  // reserved codes, a width above 8 and payloads longer than their codes
  Surface surface = compressed_surface(env, 410, 64, 16, 3);
  uint8_t raw[kTileBytes];
  for (auto& byte : raw) byte = static_cast<uint8_t>(env.random_word());
  for (uint32_t tx = 0; tx < 8; tx++) {
    for (uint32_t ty = 0; ty < 2; ty++) {
      uint32_t index = tx + 8 * ty;
      if (index < 7) {
        write_encoded_tile(env.memory, surface.descriptor, tx, ty, static_cast<uint8_t>(9 + index), {});
      } else if (index < 10) {
        CodedHeader header;
        header.width[index - 7] = 9;
        write_encoded_tile(env.memory, surface.descriptor, tx, ty, 3, pack_payload(header, raw, 96));
      } else if (index < 13) {
        CodedHeader header;
        header.width[0] = 2;
        header.width[1] = 3;
        header.width[2] = uint8_t(index - 9);
        uint8_t code = static_cast<uint8_t>(coded_size(header.width) / 32);
        write_encoded_tile(env.memory, surface.descriptor, tx, ty, code, pack_payload(header, raw, code * 32));
      } else {
        write_tile(env, surface, tx, ty, int(index % 4));
      }
    }
  }
  env.commit(410, surface.descriptor, true);
  sweep(env, surface, all);
  if (!env.drain()) return settle(env, why);
  uint32_t errors = read_errors(env);
  expect(errors == (1u << kErrDecode), "ERR_STATUS " + hex(errors) + " after decode errors, expected DECODE", why);
  env.write_reg(reg::kErrStatus, 0x3F);

  // a metadata read error fails the tiles waiting on that metadata line, then they recover
  Surface other = compressed_surface(env, 411, 64, 16, 3);
  for (uint32_t tx = 0; tx < 8; tx++) {
    for (uint32_t ty = 0; ty < 2; ty++) write_tile(env, other, tx, ty, int((tx + ty) % 4));
  }
  env.commit(411, other.descriptor, true);
  AxiErrorRule rule;
  rule.first = other.descriptor.meta;
  rule.last = other.descriptor.meta + kBeatBytes - 1;
  rule.resp = kRespSlvErr;
  rule.count = 1;
  for (auto& model : env.memories) model->add_error(rule);
  sweep(env, other, all);
  if (!env.drain()) return settle(env, why);
  for (auto& model : env.memories) model->clear_errors();
  errors = read_errors(env);
  expect(errors == (1u << kErrMetaRead), "ERR_STATUS " + hex(errors) + " after a metadata read error, expected META_READ", why);
  sweep(env, other, all);
  if (!env.drain()) return settle(env, why);
  print_coded_reads(env);
  return settle(env, why) && why->empty();
}

// throughput

bool test_throughput(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start()) return settle(env, why);
  return run_throughput(env, options, why);
}

bool run_throughput(TopEnv& env, const Options& options, std::string* why, const SurfacePrepare& prepare) {
  Surface surface = env.make_surface(500, 2, 32, 32, 0);
  if (prepare && !configure(env, prepare(&surface))) return settle(env, why);
  env.commit(500, surface.descriptor, true);
  env.set_backpressure(1.0, 1.0);

  // warm every L1 with every footprint of the trace
  for (int k = 0; k < kPorts; k++) {
    for (uint32_t v = 0; v + 1 < surface.height; v++) {
      for (uint32_t u = 0; u + 1 < surface.width; u++) env.issue(k, env.bilinear(surface, u, v));
    }
  }
  if (!env.drain()) return settle(env, why);

  uint64_t reads_before = 0;
  for (auto& model : env.memories) reads_before += model->reads_issued();
  for (int k = 0; k < kPorts; k++) {
    env.port[k].first_accept = UINT64_MAX;
    env.port[k].accepted = 0;
    uint64_t start = env.below(31 * 31);
    for (uint64_t i = 0; i < options.quads; i++) {
      uint64_t position = (start + i) % (31 * 31);
      env.issue(k, env.bilinear(surface, position % 31, position / 31));
    }
  }
  if (!env.drain(options.quads * 4 + 100000)) return settle(env, why);
  uint64_t reads_after = 0;
  for (auto& model : env.memories) reads_after += model->reads_issued();

  double lowest = 4.0;
  for (int k = 0; k < kPorts; k++) {
    const TextureClient& client = env.port[k];
    double clocks = double(client.last_accept - client.first_accept + 1);
    double lookups = 4.0 * double(client.accepted) / clocks;
    lowest = std::min(lowest, lookups);
    std::printf("L1 %d: %llu quads in %.0f clocks, %.3f lookups per clock\n", k,
                static_cast<unsigned long long>(client.accepted), clocks, lookups);
  }
  std::printf("minimum %.3f lookups per clock, target %.2f\n", lowest, 0.95 * 4);
  expect(reads_after == reads_before, "the measured trace was not all-hit: " +
                                          std::to_string(reads_after - reads_before) + " memory reads", why);
  char text[120];
  std::snprintf(text, sizeof text, "minimum of %.3f lookups per clock is below the target of 3.80", lowest);
  expect(lowest >= 0.95 * 4, text, why);
  return settle(env, why) && why->empty();
}

// statistics

bool test_stats(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.9, 0.8);
  Surface a = env.make_surface(600, 2, 64, 32, 2);
  Surface b = env.make_surface(601, 0, 128, 32, 5);
  Descriptor disabled = a.descriptor;
  disabled.enable = false;
  env.commit(600, a.descriptor, true);
  env.commit(601, b.descriptor, true);
  env.commit(602, disabled, true);

  std::vector<Quad> quads[kPorts];
  for (int k = 0; k < kPorts; k++) {
    const Surface& surface = k < 4 ? a : b;
    for (int i = 0; i < 150; i++) {
      Quad quad = env.chance(0.5) ? env.bilinear(surface, env.below(surface.width), env.below(surface.height))
                                  : env.scattered(surface);
      if (k == 0 && i % 15 == 0) quad.slot = 602;
      quads[k].push_back(quad);
    }
  }

  uint64_t previous[kNumContexts][kNumStats] = {};
  uint64_t sectors[kNumContexts] = {};
  uint64_t beats_before[kNumContexts] = {};
  for (int pass = 0; pass < 2 && env.ok(); pass++) {
    std::set<uint64_t> l1_sectors[kNumContexts];
    std::set<uint64_t> tiles[kNumContexts];
    for (int c = 0; c < kNumContexts; c++) sectors[c] = 0;
    for (int k = 0; k < kPorts; k++) {
      for (const Quad& quad : quads[k]) {
        env.issue(k, quad);
        const Descriptor& descriptor = env.registers.committed(quad.slot);
        if (!descriptor.enable) continue;
        std::set<uint64_t> distinct;
        for (int lane = 0; lane < kLanes; lane++) {
          if (!((quad.lane_valid >> lane) & 1)) continue;
          Location where = locate(descriptor, quad.x[lane], quad.y[lane]);
          distinct.insert(where.sector);
          l1_sectors[descriptor.context].insert(where.sector * 8 + k);
          tiles[descriptor.context].insert(where.tile);
        }
        sectors[descriptor.context] += distinct.size();
      }
    }
    if (!env.drain()) return settle(env, why);

    for (int c = 0; c < kNumContexts; c++) {
      uint64_t value[kNumStats];
      for (int counter = 0; counter < kNumStats; counter++) {
        env.read_stat(c, counter, &value[counter]);
        value[counter] -= previous[c][counter];
        previous[c][counter] += value[counter];
      }
      uint64_t beats = env.counts.fill_beats[c] - beats_before[c];
      beats_before[c] = env.counts.fill_beats[c];
      std::string label = "pass " + std::to_string(pass) + " context " + std::to_string(c) + ": ";
      std::printf("%sL1 %llu hits %llu misses, L2 %llu hits %llu misses, %llu fill bytes, %llu stall clocks\n",
                  label.c_str(), (unsigned long long)value[kL1Hits], (unsigned long long)value[kL1Misses],
                  (unsigned long long)value[kL2Hits], (unsigned long long)value[kL2Misses],
                  (unsigned long long)value[kFillBytes], (unsigned long long)value[kStallCycles]);
      expect(value[kFillBytes] == 32 * beats,
             label + "FILL_BYTES " + std::to_string(value[kFillBytes]) + ", memory returned " + std::to_string(beats) + " beats",
             why);
      expect(value[kL1Hits] + value[kL1Misses] == sectors[c],
             label + "L1_HITS + L1_MISSES " + std::to_string(value[kL1Hits] + value[kL1Misses]) + ", quads named " +
                 std::to_string(sectors[c]) + " distinct sectors",
             why);
      expect(value[kL2Hits] + value[kL2Misses] == value[kL1Misses],
             label + "L2_HITS + L2_MISSES differ from L1_MISSES", why);
      if (pass == 0) {
        expect(value[kL1Misses] >= l1_sectors[c].size(),
               label + "L1_MISSES below the sectors each L1 saw for the first time", why);
        expect(value[kL2Misses] >= tiles[c].size(), label + "L2_MISSES below the tiles fetched", why);
      }
    }
  }

  env.write_reg(reg::kStatsCtrl, 1);
  env.idle_clocks(10);
  for (int c = 0; c < kNumContexts; c++) {
    for (int counter = 0; counter < kNumStats; counter++) {
      uint64_t value = 0;
      env.read_stat(c, counter, &value);
      expect(value == 0, "counter " + std::to_string(counter) + " of context " + std::to_string(c) +
                             " not zero after STATS_CTRL", why);
    }
  }
  return settle(env, why) && why->empty();
}

// Every test ends with its quads answered. Nothing may arrive unasked in the clocks after,
// because a late duplicate or a stray fill would otherwise end with the simulation unseen.
constexpr int kQuietClocks = 2000;

bool check_end(TopEnv& env, std::string* why) {
  for (int k = 0; k < kPorts; k++) {
    const TextureClient& client = env.port[k];
    if (!client.busy()) continue;
    *why = "port " + std::to_string(k) + ": " + std::to_string(client.inflight.size()) +
           " accepted quads unanswered and " + std::to_string(client.queue.size() + (client.offering ? 1 : 0)) +
           " not accepted when the test ended";
    return false;
  }

  // hooks of the test may hold its locals, and any read from here on fails anyway
  env.on_answer = nullptr;
  env.on_b = nullptr;
  env.extra_check = nullptr;
  env.axil_drive = nullptr;
  env.axil_observe = nullptr;
  for (auto& model : env.memories) {
    model->on_issue = nullptr;
    model->on_beat = nullptr;
    model->latency_of = nullptr;
  }

  uint64_t reads = 0;
  for (auto& model : env.memories) reads -= model->reads_issued();
  env.idle_clocks(kQuietClocks);
  for (auto& model : env.memories) reads += model->reads_issued();
  if (!env.ok()) return settle(env, why);
  return expect(reads == 0, std::to_string(reads) + " memory reads issued after every quad was answered", why);
}

const std::map<std::string, TestFunction>& tests() {
  static const std::map<std::string, TestFunction> table = {
      {"smoke", test_smoke},
      {"registers", test_registers},
      {"random", test_random},
      {"errors", test_errors},
      {"reset", test_reset},
      {"versions", test_versions},
      {"wrap", test_wrap},
      {"upscaler", test_upscaler},
      {"compression", test_compression},
      {"compression-errors", test_compression_errors},
      {"throughput", test_throughput},
      {"stats", test_stats},
      {"fairness", test_fairness},
      {"isolation", test_isolation},
      {"quota", test_quota},
      {"progress-xbar", test_progress_xbar},
      {"progress-memory", test_progress_memory},
      {"partition-rewrite", test_partition_rewrite},
      {"wrap-traffic", test_wrap_traffic},
      {"version-race", test_version_race},
      {"wrap-outstanding", test_wrap_outstanding},
      {"wrap-blocked-port", test_wrap_blocked_port},
      {"scrub-reset", test_scrub_reset},
      {"held-channel", test_held_channel},
      {"scrub-rate", test_scrub_rate},
      {"throughput-scrub", test_throughput_scrub},
      {"held-isolation", test_held_isolation},
      {"commit-refill", test_commit_refill},
      {"commit-walk", test_commit_walk},
      {"random-compressed", test_random_compressed},
      {"upscaler-compressed", test_upscaler_compressed},
      {"fill-cost", test_fill_cost},
      {"head-of-line", test_head_of_line},
      {"stats-exact", test_stats_exact},
      {"qos-rewrite", test_qos_rewrite},
      {"quota-rewrite", test_quota_rewrite},
      {"partition-burst", test_partition_burst},
      {"xbar-rewrite", test_xbar_rewrite},
      {"commit-desc-miss", test_commit_desc_miss},
      {"commit-back-to-back", test_commit_back_to_back},
      {"commit-every-base", test_commit_every_base},
      {"commit-held-input", test_commit_held_input},
      {"commit-at-b", test_commit_at_b},
      {"commit-wrap-held", test_commit_wrap_held},
      {"xlate-mixed", test_xlate_mixed},
      {"xlate-pages", test_xlate_pages},
      {"xlate-faults", test_xlate_faults},
      {"xlate-walk-error", test_xlate_walk_error},
      {"xlate-invalidate", test_xlate_invalidate},
      {"xlate-settings", test_xlate_settings},
      {"xlate-reset", test_xlate_reset},
      {"xlate-meta-fault", test_xlate_meta_fault},
      {"xlate-meta-open", test_xlate_meta_open},
      {"xlate-id-hold", test_xlate_id_hold},
      {"xlate-fill-cost", test_xlate_fill_cost},
      {"xlate-isolation", test_xlate_isolation},
      {"xlate-fairness", test_xlate_fairness},
      {"xlate-throughput", test_xlate_throughput},
  };
  return table;
}

}  // namespace top

int main(int argc, char** argv) {
  top::Options options;
  for (int i = 1; i + 1 < argc; i += 2) {
    std::string flag = argv[i];
    std::string value = argv[i + 1];
    if (flag == "--test") {
      options.test = value;
    } else if (flag == "--seed") {
      options.seed = static_cast<uint32_t>(std::strtoul(value.c_str(), nullptr, 0));
    } else if (flag == "--name") {
      options.name = value;
    } else if (flag == "--known") {
      options.known = value;
    } else if (flag == "--quads") {
      options.quads = std::strtoull(value.c_str(), nullptr, 0);
    } else if (flag == "--weight") {
      options.weight = static_cast<uint32_t>(std::strtoul(value.c_str(), nullptr, 0));
    } else if (flag == "--cap") {
      options.beat_cap = static_cast<uint32_t>(std::strtoul(value.c_str(), nullptr, 0));
    }
  }
  if (options.name.empty()) options.name = "top-" + options.test;

  ctc::Verdict verdict;
  if (!options.known.empty() && !verdict.load(options.known)) {
    std::printf("cannot read %s\n", options.known.c_str());
    verdict.record(options.name, false, "known failure list missing");
    return verdict.finish();
  }
  auto found = top::tests().find(options.test);
  // a missing test fails even when its name is on the known-failure list
  if (found == top::tests().end()) {
    std::printf("FAIL %s: no test named '%s'\n", options.name.c_str(), options.test.c_str());
    return 1;
  }

  std::printf("test %s seed %u\n", options.test.c_str(), options.seed);
  std::string why;
  bool passed;
  {
    top::TopEnv env(options.seed);
    passed = found->second(env, options, &why);
    if (passed && !env.ok()) {
      passed = false;
      why = env.error;
    }
    if (passed) passed = top::check_end(env, &why);
    std::printf("%llu clocks\n", static_cast<unsigned long long>(env.now()));
  }
  verdict.record(options.name, passed, why);
  return verdict.finish();
}
