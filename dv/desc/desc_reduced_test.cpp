#include "desc_env.h"

using namespace desc;

// Contexts at or above NUM_CTX do not exist in a reduced build. Their register words and
// counters are taken to be unmapped addresses, so every access returns SLVERR with zero read
// data, has no effect and sets ERR_STATUS.CONFIG. The floor rule sums over the present contexts.
static_assert(kNumCtx < 8, "build with DESC_NUM_CTX below 8");

namespace {

constexpr int kSlots = 8;

void check_cfg(Env& env) {
  Vdut* d = env.dut();
  const RegModel& m = env.model;
  if (d->cfg_part_mode != (m.control & 3)) env.fail("cfg_part_mode");
  if (d->cfg_beat_cap != m.beat_cap) env.fail("cfg_beat_cap");
  for (int c = 0; c < kNumCtx; c++) {
    if (get_bits(d->cfg_way_mask, 16 * c, 16) != m.way_mask[c]) env.fail("cfg_way_mask " + std::to_string(c));
    if (get_bits(d->cfg_weight, 4 * c, 4) != m.weight[c]) env.fail("cfg_weight " + std::to_string(c));
    if (get_bits(d->cfg_quota, 7 * c, 7) != m.quota[c]) env.fail("cfg_quota " + std::to_string(c));
    if (get_bits(d->cfg_floor, 7 * c, 7) != m.floor[c]) env.fail("cfg_floor " + std::to_string(c));
    if (get_bits(d->cfg_tb_rate, 9 * c, 9) != m.tb_rate[c]) env.fail("cfg_tb_rate " + std::to_string(c));
    if (get_bits(d->cfg_tb_depth, 16 * c, 16) != m.tb_depth[c]) env.fail("cfg_tb_depth " + std::to_string(c));
  }
}

void expect_read(Env& env, uint16_t addr, uint32_t value) {
  Result r = env.read(addr);
  if (r.resp != kOkay || r.data != value)
    env.fail("read " + hex(addr) + " gave " + hex(r.data) + " resp " + std::to_string(r.resp) +
             ", expected " + hex(value));
}

void expect_unmapped_read(Env& env, uint16_t addr) {
  Result r = env.read(addr);
  if (r.resp != kSlvErr || r.data != 0)
    env.fail("read of absent " + hex(addr) + " gave " + hex(r.data) + " resp " + std::to_string(r.resp));
}

void expect_write(Env& env, uint16_t addr, uint32_t data, uint8_t resp) {
  Result r = env.write(addr, data, 0xF);
  if (r.resp != resp)
    env.fail("write " + hex(addr) + " data " + hex(data) + " resp " + std::to_string(r.resp) +
             ", expected " + std::to_string(resp));
}

bool test_absent_reads(Tally& tally) {
  Env env(21);
  env.start();
  for (int c = 0; c < kNumCtx; c++) {
    expect_read(env, ctx_addr(c, kWayMask), 0xFFFF);
    expect_read(env, ctx_addr(c, kWeight), 1);
    expect_read(env, ctx_addr(c, kQuota), 64);
    expect_read(env, ctx_addr(c, kFloor), 0);
    expect_read(env, ctx_addr(c, kTbRate), 256);
    expect_read(env, ctx_addr(c, kTbDepth), 1024);
  }
  expect_read(env, kErrStatus, 0);
  for (int c = kNumCtx; c < kSlots; c++) {
    for (int word = 0; word < 8; word++) expect_unmapped_read(env, ctx_addr(c, 4 * word));
    for (int kind = 0; kind < 6; kind++) {
      expect_unmapped_read(env, stat_addr(c, kind, false));
      expect_unmapped_read(env, stat_addr(c, kind, true));
    }
  }
  expect_read(env, kErrStatus, 1u << kErrConfig);
  tally.record("absent_context_reads", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_absent_writes(Tally& tally) {
  Env env(22);
  env.start();
  for (int c = kNumCtx; c < kSlots; c++) {
    expect_write(env, ctx_addr(c, kWayMask), 0x00F0, kSlvErr);
    expect_write(env, ctx_addr(c, kWeight), 7, kSlvErr);
    expect_write(env, ctx_addr(c, kQuota), 16, kSlvErr);
    expect_write(env, ctx_addr(c, kFloor), 2, kSlvErr);
    expect_write(env, ctx_addr(c, kTbRate), 128, kSlvErr);
    expect_write(env, ctx_addr(c, kTbDepth), 64, kSlvErr);
    expect_write(env, stat_addr(c, 0, false), 1, kSlvErr);
  }
  env.idle(2);
  check_cfg(env);
  for (int c = kNumCtx; c < kSlots; c++) {
    expect_unmapped_read(env, ctx_addr(c, kWeight));
    expect_unmapped_read(env, ctx_addr(c, kQuota));
  }

  // the floor reserve counts present contexts only
  expect_write(env, ctx_addr(0, kFloor), 64 - (kNumCtx - 1), kOkay);
  expect_write(env, ctx_addr(1, kFloor), 2, kSlvErr);
  expect_write(env, ctx_addr(0, kFloor), 0, kOkay);

  // present contexts still take writes
  expect_write(env, ctx_addr(kNumCtx - 1, kWeight), 9, kOkay);
  expect_read(env, ctx_addr(kNumCtx - 1, kWeight), 9);
  expect_read(env, kErrStatus, 1u << kErrConfig);
  env.idle(2);
  check_cfg(env);
  tally.record("absent_context_writes", env.error.empty(), env.error);
  return env.error.empty();
}

// random register traffic over every context slot against the register model
bool test_random(Tally& tally, uint32_t seed) {
  Env env(seed);
  env.start();
  Bench& bench = env.bench;
  env.axil.aw_rate = 0.7;
  env.axil.b_rate = 0.6;
  env.axil.r_rate = 0.8;
  const int operations = 1500;
  for (int i = 0; i < operations && env.error.empty(); i++) {
    uint16_t addr = ctx_addr(bench.below(kSlots), 4 * bench.below(8));
    if (bench.chance(0.1)) addr = stat_addr(bench.below(kSlots), bench.below(8), bench.chance(0.5));
    if (bench.chance(0.5)) {
      uint32_t data = bench.chance(0.2) ? bench.word() : bench.below(80);
      env.axil.write(addr, data, bench.chance(0.8) ? 0xF : bench.below(16));
    } else {
      env.axil.read(addr);
    }
    // one access at a time keeps the expected order of reads and writes
    env.drain();
  }
  for (int c = 0; c < kSlots; c++)
    for (int w = 0; w < 6; w++) env.read(ctx_addr(c, 4 * w));
  expect_read(env, kErrStatus, env.model.err_status);
  env.idle(2);
  check_cfg(env);
  tally.record("random_seed" + std::to_string(seed), env.error.empty(), env.error);
  return env.error.empty();
}

bool test_statistics(Tally& tally) {
  Env env(23);
  env.start();
  env.stat_source = [](Env& e, StatEvents& events) {
    Bench& bench = e.bench;
    for (int k = 0; k < kNumL1; k++) {
      if (bench.chance(0.7)) events.l1_valid |= 1u << k;
      events.l1_ctx[k] = bench.below(kNumCtx);
      events.l1_hits[k] = bench.below(5);
      events.l1_misses[k] = bench.below(5 - events.l1_hits[k]);
    }
    for (int p = 0; p < kNumSlice; p++) {
      int outcome = bench.below(3);
      if (outcome == 1) events.l2_hit |= 1u << p;
      if (outcome == 2) events.l2_miss |= 1u << p;
      events.l2_ctx[p] = bench.below(kNumCtx);
      if (bench.chance(0.6)) events.beat |= 1u << p;
      events.beat_ctx[p] = bench.below(kNumCtx);
    }
    events.blocked = bench.word() & bench.word() & ((1u << (kNumSlice * kNumCtx)) - 1);
  };
  env.idle(3000);
  env.stat_source = nullptr;
  env.idle(4);
  for (int c = 0; c < kNumCtx; c++)
    for (int kind = 0; kind < 6; kind++) {
      Result low = env.read(stat_addr(c, kind, false));
      Result high = env.read(stat_addr(c, kind, true));
      uint64_t seen = (static_cast<uint64_t>(high.data) << 32) | low.data;
      if (low.resp != kOkay || high.resp != kOkay || seen != env.stats.get(c, kind))
        env.fail("counter ctx " + std::to_string(c) + " kind " + std::to_string(kind) + " " + hex(seen) +
                 " expected " + hex(env.stats.get(c, kind)));
    }
  tally.record("statistics", env.error.empty(), env.error);
  return env.error.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  test_absent_reads(tally);
  test_absent_writes(tally);
  for (uint32_t seed : {31u, 32u}) test_random(tally, seed);
  test_statistics(tally);
  return tally.finish();
}
