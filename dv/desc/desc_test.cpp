#include <cstring>

#include "Vdut___024root.h"
#include "ctc_regs.h"
#include "desc_env.h"

using namespace desc;

// the software header against the addresses this test uses
static_assert(CTC_ID == kId && CTC_STATUS == kStatus && CTC_CONTROL == kControl, "globals");
static_assert(CTC_ERR_STATUS == kErrStatus && CTC_ERR_IRQ_EN == kErrIrqEn, "error registers");
static_assert(CTC_BEAT_CAP == kBeatCap && CTC_SCRUB_RATE == kScrubRate, "port registers");
static_assert(CTC_STATS_CTRL == kStatsCtrl && CTC_ID_VALUE == kBlockId, "id and stats control");
static_assert(CTC_ERR_CONFIG == (1u << kErrConfig), "config error bit");
static_assert(CTC_WAY_MASK(3) == 0x160 && CTC_TB_DEPTH(7) == 0x1F4, "context registers");
static_assert(CTC_QUOTA(1) == 0x128 && CTC_FLOOR(2) == 0x14C, "quota and floor");
static_assert(CTC_STAT_LO(2, CTC_STAT_FILL_BYTES) == 0x10A0, "statistics low word");
static_assert(CTC_STAT_HI(7, CTC_STAT_STALL_CYCLES) == 0x11EC, "statistics high word");
static_assert(CTC_DESC_REG(1023, CTC_DESC_VERSION) == 0xFFFC, "last descriptor word");
static_assert(CTC_DESC_REG(5, CTC_DESC_FORMAT) == 0x80AC, "descriptor format word");
static_assert(CTC_XLATE_INVAL == kXlateInval && CTC_XLATE_FAULT == kXlateFault, "translation globals");
static_assert(CTC_XLATE(2) == 0x158 && CTC_XLATE_HI(7) == 0x1FC, "translation context registers");
static_assert(CTC_ERR_XLATE == (1u << kErrXlate) && CTC_ERR_ALL == kErrMask, "translation error bit");
static_assert(CTC_STAT_LO(1, CTC_STAT_XLATE_WALKS) == 0x1070 && CTC_STAT_HI(7, CTC_STAT_XLATE_FAULTS) == 0x11FC,
              "translation counters");
static_assert(CTC_FORMAT_ENABLE == 1 && CTC_FORMAT_TEXEL_MASK == 6 && CTC_FORMAT_COMPRESSED == 0x10 &&
                  CTC_FORMAT_CTX_MASK == 0x700,
              "format fields");

namespace {

const uint32_t kSeeds[] = {1, 7, 42, 1234};

// configuration outputs against the register model
void check_cfg(Env& env) {
  Vdut* d = env.dut();
  const RegModel& m = env.model;
  if (d->cfg_part_mode != (m.control & 3)) env.fail("cfg_part_mode");
  if (d->cfg_stereo_a != ((m.control >> 4) & 7)) env.fail("cfg_stereo_a");
  if (d->cfg_stereo_b != ((m.control >> 8) & 7)) env.fail("cfg_stereo_b");
  if (d->cfg_beat_cap != m.beat_cap) env.fail("cfg_beat_cap");
  if (d->cfg_scrub_rate != m.scrub_rate) env.fail("cfg_scrub_rate");
  for (int c = 0; c < kNumCtx; c++) {
    if (get_bits(d->cfg_way_mask, 16 * c, 16) != m.way_mask[c]) env.fail("cfg_way_mask " + std::to_string(c));
    if (get_bits(d->cfg_weight, 4 * c, 4) != m.weight[c]) env.fail("cfg_weight " + std::to_string(c));
    if (get_bits(d->cfg_quota, 7 * c, 7) != m.quota[c]) env.fail("cfg_quota " + std::to_string(c));
    if (get_bits(d->cfg_floor, 7 * c, 7) != m.floor[c]) env.fail("cfg_floor " + std::to_string(c));
    if (get_bits(d->cfg_tb_rate, 9 * c, 9) != m.tb_rate[c]) env.fail("cfg_tb_rate " + std::to_string(c));
    if (get_bits(d->cfg_tb_depth, 16 * c, 16) != m.tb_depth[c]) env.fail("cfg_tb_depth " + std::to_string(c));
    if (get_bits(d->cfg_xlate_enable, c, 1) != (m.xlate[c] & 1)) env.fail("cfg_xlate_enable " + std::to_string(c));
    if (get_bits(d->cfg_xlate_base, 28 * c, 28) != m.xlate_base(c)) env.fail("cfg_xlate_base " + std::to_string(c));
  }
}

void expect_read(Env& env, uint16_t addr, uint32_t value) {
  Result r = env.read(addr);
  if (r.resp != kOkay || r.data != value)
    env.fail("read " + hex(addr) + " gave " + hex(r.data) + " resp " + std::to_string(r.resp) +
             ", expected " + hex(value));
}

void expect_write(Env& env, uint16_t addr, uint32_t data, uint8_t strb, uint8_t resp) {
  Result r = env.write(addr, data, strb);
  if (r.resp != resp)
    env.fail("write " + hex(addr) + " data " + hex(data) + " resp " + std::to_string(r.resp) +
             ", expected " + std::to_string(resp));
}

uint64_t read_counter(Env& env, int ctx, int kind) {
  Result low = env.read(stat_addr(ctx, kind, false));
  Result high = env.read(stat_addr(ctx, kind, true));
  if (low.resp != kOkay || high.resp != kOkay) env.fail("statistics read resp");
  return (static_cast<uint64_t>(high.data) << 32) | low.data;
}

// test preset of one counter, between clocks with no events in flight
void preset_counter(Env& env, int ctx, int kind, uint64_t value) {
  auto& count = env.dut()->rootp->ctc_desc_harness__DOT__u_ctrl__DOT__u_stats__DOT__count_reg;
  int lsb = (ctx * kStatKinds + kind) * 48;
  put_bits(count, lsb, 48, value);
  env.stats.set(ctx, kind, value);
}

bool test_reset_values(Tally& tally) {
  Env env(1);
  env.start();
  if (env.init_cycles > 1100) env.fail("init walk took " + std::to_string(env.init_cycles));
  expect_read(env, kId, kBlockId);
  expect_read(env, kStatus, 1);
  expect_read(env, kControl, 0);
  expect_read(env, kErrStatus, 0);
  expect_read(env, kErrIrqEn, 0);
  expect_read(env, kBeatCap, 128);
  expect_read(env, kScrubRate, 16);
  expect_read(env, kStatsCtrl, 0);
  expect_read(env, kXlateInval, 0);
  expect_read(env, kXlateFault, 0);
  for (int c = 0; c < kNumCtx; c++) {
    expect_read(env, ctx_addr(c, kWayMask), 0xFFFF);
    expect_read(env, ctx_addr(c, kWeight), 1);
    expect_read(env, ctx_addr(c, kQuota), 64);
    expect_read(env, ctx_addr(c, kFloor), 0);
    expect_read(env, ctx_addr(c, kTbRate), 256);
    expect_read(env, ctx_addr(c, kTbDepth), 1024);
    expect_read(env, ctx_addr(c, 0x18), 0);
    expect_read(env, ctx_addr(c, 0x1C), 0);
    for (int kind = 0; kind < kStatKinds; kind++) {
      expect_read(env, stat_addr(c, kind, false), 0);
      expect_read(env, stat_addr(c, kind, true), 0);
    }
  }
  for (int slot : {0, 1, 511, 1023})
    for (int word = 0; word < 8; word++) expect_read(env, desc_addr(slot, word), 0);
  check_cfg(env);
  if (env.dut()->irq) env.fail("irq after reset");
  tally.record("reset_values", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_register_rules(Tally& tally) {
  Env env(2);
  env.start();
  struct Step {
    uint16_t addr;
    uint32_t data;
    uint8_t strb;
    uint8_t resp;
  };
  const Step steps[] = {
      {ctx_addr(0, kWeight), 0, 0xF, kSlvErr},
      {ctx_addr(0, kWeight), 15, 0xF, kOkay},
      {ctx_addr(0, kWeight), 0x10, 0xF, kSlvErr},
      {ctx_addr(1, kQuota), 0, 0xF, kSlvErr},
      {ctx_addr(1, kQuota), 65, 0xF, kSlvErr},
      {ctx_addr(1, kQuota), 64, 0xF, kOkay},
      {ctx_addr(1, kQuota), 10, 0xF, kOkay},
      {ctx_addr(1, kFloor), 11, 0xF, kSlvErr},
      {ctx_addr(1, kFloor), 10, 0xF, kOkay},
      {ctx_addr(1, kQuota), 9, 0xF, kSlvErr},
      {ctx_addr(1, kQuota), 10, 0xF, kOkay},
      // reserve sum 10 + 40 + 6 x 1 = 56
      {ctx_addr(2, kFloor), 40, 0xF, kOkay},
      // 10 + 40 + 10 + 5 = 65
      {ctx_addr(3, kFloor), 10, 0xF, kSlvErr},
      {ctx_addr(3, kFloor), 9, 0xF, kOkay},
      // a floor of 1 reserves what a floor of 0 does
      {ctx_addr(4, kFloor), 1, 0xF, kOkay},
      {ctx_addr(4, kFloor), 2, 0xF, kSlvErr},
      {ctx_addr(4, kFloor), 0, 0xF, kOkay},
      {ctx_addr(3, kFloor), 0, 0xF, kOkay},
      {ctx_addr(5, kTbRate), 0, 0xF, kSlvErr},
      {ctx_addr(5, kTbRate), 257, 0xF, kSlvErr},
      {ctx_addr(5, kTbRate), 1, 0xF, kOkay},
      {ctx_addr(5, kTbRate), 256, 0xF, kOkay},
      {ctx_addr(6, kTbDepth), 7, 0xF, kSlvErr},
      {ctx_addr(6, kTbDepth), 8, 0xF, kOkay},
      {ctx_addr(6, kTbDepth), 0xFFFF, 0xF, kOkay},
      // high byte only: 0x0400 becomes 0x0000
      {ctx_addr(7, kTbDepth), 0, 0x2, kSlvErr},
      {ctx_addr(7, kTbDepth), 0x1200, 0x2, kOkay},
      {ctx_addr(5, kWayMask), 0x1234, 0x1, kOkay},
      {ctx_addr(5, kQuota), 0, 0x0, kOkay},
      {kBeatCap, 7, 0xF, kSlvErr},
      {kBeatCap, 513, 0xF, kSlvErr},
      {kBeatCap, 8, 0xF, kOkay},
      {kBeatCap, 512, 0xF, kOkay},
      {kScrubRate, 0, 0xF, kSlvErr},
      {kScrubRate, 257, 0xF, kSlvErr},
      {kScrubRate, 1, 0xF, kOkay},
      {kScrubRate, 256, 0xF, kOkay},
      {kControl, 3, 0xF, kSlvErr},
      {kControl, 0x652, 0xF, kOkay},
      {kId, 0, 0xF, kOkay},
      {kStatus, 0xFFFFFFFF, 0xF, kOkay},
      {ctx_addr(2, kXlate), 0xFFFFFFFF, 0xF, kOkay},
      {ctx_addr(2, kXlateHi), 0x1FF, 0xF, kOkay},
      {kXlateFault, 0xFFFFFFFF, 0xF, kOkay},
      {kXlateInval, 0, 0xF, kOkay},
  };
  for (const Step& s : steps) expect_write(env, s.addr, s.data, s.strb, s.resp);
  expect_read(env, ctx_addr(0, kWeight), 15);
  expect_read(env, ctx_addr(1, kQuota), 10);
  expect_read(env, ctx_addr(1, kFloor), 10);
  expect_read(env, ctx_addr(2, kFloor), 40);
  expect_read(env, ctx_addr(3, kFloor), 0);
  expect_read(env, ctx_addr(5, kWayMask), 0xFF34);
  expect_read(env, ctx_addr(5, kQuota), 64);
  expect_read(env, ctx_addr(7, kTbDepth), 0x1200);
  expect_read(env, ctx_addr(2, kXlate), 0xFFFFF001);
  expect_read(env, ctx_addr(2, kXlateHi), 0xFF);
  expect_read(env, kXlateFault, 0);
  expect_read(env, kXlateInval, 0);
  expect_read(env, kControl, 0x652);
  expect_read(env, kId, kBlockId);
  expect_read(env, kErrStatus, 1u << kErrConfig);
  env.idle(2);
  check_cfg(env);
  tally.record("register_rules", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_unmapped_and_irq(Tally& tally) {
  Env env(3);
  env.start();
  for (uint16_t addr : {0x0028, 0x003C, 0x00FC, 0x0200, 0x0FFC, 0x1200, 0x7FFC}) {
    Result r = env.read(addr);
    if (r.resp != kSlvErr) env.fail("read of unmapped " + hex(addr) + " not SLVERR");
  }
  for (uint16_t addr : {0x0028, 0x0200, 0x1000, 0x1004, 0x7FFC})
    expect_write(env, addr, 0x5A5A5A5A, 0xF, kSlvErr);
  expect_read(env, kErrStatus, 1u << kErrConfig);
  env.idle(3);
  if (env.dut()->irq) env.fail("irq without enable");
  expect_write(env, kErrIrqEn, 1u << kErrConfig, 0xF, kOkay);
  env.idle(3);
  if (!env.dut()->irq) env.fail("irq missing with CONFIG enabled");
  // writing zeros clears nothing
  expect_write(env, kErrStatus, 0, 0xF, kOkay);
  expect_read(env, kErrStatus, 1u << kErrConfig);
  expect_write(env, kErrStatus, 1u << kErrConfig, 0xF, kOkay);
  env.model.err_status = 0;
  expect_read(env, kErrStatus, 0);
  env.idle(3);
  if (env.dut()->irq) env.fail("irq after W1C");

  // event pulses are sticky
  expect_write(env, kErrIrqEn, 1u << 2, 0xF, kOkay);
  for (int bit = 0; bit < 5; bit++) {
    env.err_event = 1u << bit;
    env.step();
    env.err_event = 0;
    env.idle(3);
    bool irq_expected = bit >= 2;
    if (env.dut()->irq != irq_expected) env.fail("irq after event " + std::to_string(bit));
  }
  expect_read(env, kErrStatus, 0x1F);
  expect_write(env, kErrStatus, 0x04, 0xF, kOkay);
  expect_read(env, kErrStatus, 0x1B);
  env.idle(3);
  if (env.dut()->irq) env.fail("irq after clearing the enabled bit");
  // a strobe-less W1C clears nothing
  expect_write(env, kErrStatus, 0x1B, 0x0, kOkay);
  expect_read(env, kErrStatus, 0x1B);
  tally.record("unmapped_and_irq", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_staged_commit(Tally& tally) {
  Env env(4);
  env.start();
  const int slot = 5;
  expect_write(env, desc_addr(slot, 0), 0x12345ABC, 0xF, kOkay);
  expect_write(env, desc_addr(slot, 1), 0xFFFFFFAB, 0x1, kOkay);
  expect_write(env, desc_addr(slot, 2), 0x00000203, 0x1, kOkay);
  expect_write(env, desc_addr(slot, 2), 0x00000400, 0x2, kOkay);
  expect_write(env, desc_addr(slot, 3), 0xFFFFF215, 0xF, kOkay);
  expect_write(env, desc_addr(slot, 4), 0xFFFFFFFF, 0xC, kOkay);
  expect_write(env, desc_addr(slot, 6), 0xDEADBEEF, 0xF, kOkay);
  // staged words are not visible before the commit
  expect_read(env, desc_addr(slot, 6), 0);
  uint64_t before = env.bcasts;
  expect_write(env, desc_addr(slot, 7), 0x107, 0xF, kOkay);
  if (env.bcasts != before + 1) env.fail("version write gave no broadcast");
  const uint32_t words[8] = {0x12345000, 0xAB, 0x0403, 0x215, 0xFFFF0000, 0, 0xDEADBEEF, 7};
  for (int w = 0; w < 8; w++) expect_read(env, desc_addr(slot, w), words[w]);

  // the record fields as the shared definitions place them
  Record r = env.model.desc.record(slot);
  Record literal;
  literal.set(0, 1, 1);
  literal.set(1, 28, 0xAB12345ull);
  literal.set(29, 16, 0x0403);
  literal.set(45, 2, 2);
  literal.set(47, 1, 1);
  literal.set(48, 28, 0x00FFFF0ull);
  literal.set(76, 3, 2);
  literal.set(79, 32, 0xDEADBEEF);
  literal.set(111, 8, 7);
  if (r != literal) env.fail("record " + r.text() + " expected " + literal.text());

  // a refill sees the commit
  env.l1[3].slots = {slot};
  env.l1[3].rate = 1.0;
  env.idle(1);
  env.l1[3].rate = 0.0;
  env.drain();
  if (env.l1[3].answers == 0) env.fail("no refill answer");

  // version strobe clear keeps the version and commits the staged words
  expect_write(env, desc_addr(slot, 6), 0x01020304, 0x3, kOkay);
  expect_write(env, desc_addr(slot, 7), 0x99, 0xE, kOkay);
  expect_read(env, desc_addr(slot, 6), 0xDEAD0304);
  expect_read(env, desc_addr(slot, 7), 7);
  // a version write with an empty buffer commits the version alone
  expect_write(env, desc_addr(slot, 7), 0x08, 0x1, kOkay);
  expect_read(env, desc_addr(slot, 6), 0xDEAD0304);
  expect_read(env, desc_addr(slot, 7), 8);
  if (env.bcasts != before + 3) env.fail("broadcast count " + std::to_string(env.bcasts - before));
  tally.record("staged_commit", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_second_slot(Tally& tally) {
  Env env(5);
  env.start();
  expect_write(env, desc_addr(9, 0), 0x00009000, 0xF, kOkay);
  expect_write(env, desc_addr(10, 2), 0x1111, 0xF, kSlvErr);
  expect_read(env, kErrStatus, 1u << kErrConfig);
  // the version write of another slot leaves the buffer alone
  expect_write(env, desc_addr(10, 7), 0x33, 0xF, kOkay);
  expect_read(env, desc_addr(10, 2), 0);
  expect_read(env, desc_addr(10, 0), 0);
  expect_read(env, desc_addr(10, 7), 0x33);
  expect_write(env, desc_addr(9, 1), 0x12, 0xF, kOkay);
  expect_write(env, desc_addr(9, 7), 0x01, 0xF, kOkay);
  expect_read(env, desc_addr(9, 0), 0x9000);
  expect_read(env, desc_addr(9, 1), 0x12);
  expect_read(env, desc_addr(9, 7), 0x01);
  // the buffer is free again
  expect_write(env, desc_addr(10, 2), 0x2222, 0xF, kOkay);
  expect_write(env, desc_addr(10, 7), 0x34, 0xF, kOkay);
  expect_read(env, desc_addr(10, 2), 0x2222);
  // a staged write with no strobes still takes the buffer
  expect_write(env, desc_addr(11, 0), 0xFFFFFFFF, 0x0, kOkay);
  expect_write(env, desc_addr(12, 0), 0xFFFFFFFF, 0xF, kSlvErr);
  expect_write(env, desc_addr(11, 7), 0x02, 0xF, kOkay);
  expect_read(env, desc_addr(11, 0), 0);
  tally.record("second_slot_slverr", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_commit_hold(Tally& tally) {
  Env env(6);
  env.start();
  expect_write(env, desc_addr(20, 6), 0xCAFEF00D, 0xF, kOkay);
  env.commit_hold = true;
  uint64_t before = env.bcasts;
  uint64_t version_id = env.axil.write(desc_addr(20, 7), 0x40, 0xF);
  env.idle(30);
  uint64_t weight_id = env.axil.write(ctx_addr(0, kWeight), 3, 0xF);
  env.idle(30);
  if (env.bcasts != before) env.fail("broadcast while held");
  if (!env.write_results.empty() && env.write_results.back().id == version_id)
    env.fail("B while held");
  if (!env.dut()->commit_held) env.fail("commit_held low while held");
  if (env.dut()->s_axil_awready || env.dut()->s_axil_wready) env.fail("write channel open while held");
  // reads go on
  expect_read(env, kStatus, 3);
  expect_read(env, desc_addr(20, 6), 0);
  expect_read(env, ctx_addr(0, kWeight), 1);
  env.commit_hold = false;
  Result v = env.wait_write(version_id);
  Result w = env.wait_write(weight_id);
  if (v.resp != kOkay || w.resp != kOkay) env.fail("responses after release");
  if (w.cycle <= v.cycle) env.fail("later write answered before the held one");
  if (env.bcasts != before + 1) env.fail("no broadcast after release");
  expect_read(env, kStatus, 1);
  expect_read(env, desc_addr(20, 6), 0xCAFEF00D);
  expect_read(env, desc_addr(20, 7), 0x40);
  tally.record("commit_hold", env.error.empty(), env.error);
  return env.error.empty();
}

// a hold with no version write waiting stops nothing, then catches the next version write
bool test_hold_without_version(Tally& tally) {
  Env env(13);
  env.start();
  env.commit_hold = true;
  env.idle(4);
  if (env.dut()->commit_held) env.fail("commit_held high with no version write");
  expect_read(env, kStatus, 1);
  expect_write(env, ctx_addr(3, kWeight), 5, 0xF, kOkay);
  expect_write(env, kBeatCap, 64, 0xF, kOkay);
  expect_write(env, desc_addr(30, 0), 0x00042000, 0xF, kOkay);
  expect_write(env, desc_addr(30, 6), 0x600DF00D, 0xF, kOkay);
  expect_read(env, ctx_addr(3, kWeight), 5);
  expect_read(env, kBeatCap, 64);
  expect_read(env, kStatus, 1);

  uint64_t before = env.bcasts;
  uint64_t version_id = env.axil.write(desc_addr(30, 7), 0x11, 0xF);
  env.idle(40);
  if (env.bcasts != before) env.fail("broadcast while held");
  for (const auto& result : env.write_results)
    if (result.id == version_id) env.fail("B while held");
  if (!env.dut()->commit_held) env.fail("commit_held low with a version write held");
  expect_read(env, kStatus, 3);
  expect_read(env, desc_addr(30, 6), 0);

  env.commit_hold = false;
  Result v = env.wait_write(version_id);
  if (v.resp != kOkay) env.fail("held version write answered " + std::to_string(v.resp));
  if (env.bcasts != before + 1) env.fail("no broadcast after release");
  expect_read(env, kStatus, 1);
  expect_read(env, desc_addr(30, 0), 0x00042000);
  expect_read(env, desc_addr(30, 6), 0x600DF00D);
  expect_read(env, desc_addr(30, 7), 0x11);
  env.idle(2);
  check_cfg(env);
  tally.record("hold_without_version", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_refill_throughput(Tally& tally) {
  Env env(7);
  env.start();
  for (int k = 0; k < kNumL1; k++) env.l1[k].rate = 1.0;
  env.idle(20);
  uint64_t begin = env.refill_answers;
  const int window = 2000;
  env.idle(window);
  uint64_t all = env.refill_answers - begin;
  for (int k = 0; k < kNumL1; k++) env.l1[k].rate = 0.0;
  env.drain();
  uint64_t least = ~0ull;
  for (int k = 0; k < kNumL1; k++) least = std::min<uint64_t>(least, env.l1[k].answers);

  // one L1 alone
  env.l1[0].rate = 1.0;
  env.idle(20);
  begin = env.refill_answers;
  env.idle(window);
  uint64_t single = env.refill_answers - begin;
  env.l1[0].rate = 0.0;
  env.drain();

  if (all + 2 < window) env.fail("eight L1s got " + std::to_string(all) + " answers in " + std::to_string(window) + " clocks");
  if (least < window / kNumL1) env.fail("an L1 got only " + std::to_string(least) + " answers");
  if (single + 2 < window) env.fail("one L1 got " + std::to_string(single) + " answers in " + std::to_string(window) + " clocks");
  std::printf("refill answers per clock: eight L1s %.3f, one L1 %.3f\n",
              static_cast<double>(all) / window, static_cast<double>(single) / window);
  tally.record("refill_throughput", env.error.empty(), env.error);
  return env.error.empty();
}

// register writes and reads back to back on every channel
bool test_back_to_back(Tally& tally) {
  Env env(12);
  env.start();
  const int count = 64;
  uint64_t begin = env.cycle();
  for (int i = 0; i < count; i++) {
    env.axil.write(ctx_addr(i % kNumCtx, kWayMask), env.bench.word() & 0xFFFF);
    env.axil.read(ctx_addr((i + 3) % kNumCtx, kTbDepth));
  }
  env.drain();
  uint64_t elapsed = env.cycle() - begin;
  if (elapsed > count + 4)
    env.fail(std::to_string(count) + " writes and reads took " + std::to_string(elapsed) + " clocks");
  check_cfg(env);
  tally.record("back_to_back", env.error.empty(), env.error);
  return env.error.empty();
}

// refills of one slot streaming while it is committed again and again
bool test_refill_race(Tally& tally, uint32_t seed) {
  Env env(seed);
  env.start();
  const int hot = 33;
  for (int k = 0; k < kNumL1; k++) {
    env.l1[k].slots = {hot, hot, hot, hot + 1};
    env.l1[k].rate = 0.9;
  }
  env.axil.b_rate = 0.6;
  env.axil.r_rate = 0.7;
  uint64_t before = env.bcasts;
  uint64_t begin = env.cycle();
  const int commits = 60;
  for (int i = 0; i < commits && env.error.empty(); i++) {
    int words = 1 + env.bench.below(4);
    for (int j = 0; j < words; j++)
      env.axil.write(desc_addr(hot, env.bench.below(7)), env.bench.word(), 1 + env.bench.below(15));
    env.axil.write(desc_addr(hot, 7), i + 1, 0xF);
    // descriptor reads racing the commit may return either side
    env.axil.read(desc_addr(hot, env.bench.below(8)));
    env.drain(20000, false);
    env.idle(env.bench.below(6));
  }
  for (int k = 0; k < kNumL1; k++) env.l1[k].rate = 0.0;
  env.drain();
  if (env.bcasts != before + commits) env.fail("broadcasts " + std::to_string(env.bcasts - before));
  uint64_t elapsed = env.cycle() - begin;
  if (env.refill_answers * 2 < elapsed)
    env.fail("only " + std::to_string(env.refill_answers) + " refill answers in " +
             std::to_string(elapsed) + " clocks");
  tally.record("refill_race_seed" + std::to_string(seed), env.error.empty(), env.error);
  return env.error.empty();
}

// random register and descriptor traffic against the models
bool test_random(Tally& tally, uint32_t seed) {
  Env env(seed);
  env.start();
  Bench& bench = env.bench;
  env.axil.aw_rate = 0.3 + 0.7 * (bench.below(100) / 100.0);
  env.axil.w_rate = 0.3 + 0.7 * (bench.below(100) / 100.0);
  env.axil.ar_rate = 0.3 + 0.7 * (bench.below(100) / 100.0);
  env.axil.b_rate = 0.3 + 0.7 * (bench.below(100) / 100.0);
  env.axil.r_rate = 0.3 + 0.7 * (bench.below(100) / 100.0);
  for (int k = 0; k < kNumL1; k++) {
    env.l1[k].slots = {0, 1, 2, 3, 100 + k};
    env.l1[k].rate = 0.2;
  }

  const uint16_t reg_addrs[] = {kControl, kErrIrqEn, kBeatCap, kScrubRate, kErrStatus, kId,
                                0x0024, 0x0300, 0x1000, 0x1034, 0x7000};
  auto random_reg = [&]() -> uint16_t {
    if (bench.chance(0.6)) {
      int c = bench.below(kNumCtx);
      return ctx_addr(c, 4 * bench.below(8));
    }
    return reg_addrs[bench.below(sizeof reg_addrs / sizeof reg_addrs[0])];
  };
  auto random_value = [&](uint16_t addr) -> uint32_t {
    if (bench.chance(0.2)) return bench.word();
    switch (addr & 0x1F) {
      case kQuota:
      case kFloor: return bench.below(70);
      case kWeight: return bench.below(16);
      default: return bench.below(600);
    }
  };
  auto random_strb = [&]() -> uint8_t { return bench.chance(0.8) ? 0xF : bench.below(16); };

  // keys: register address, or 0x10000 + slot
  auto key_of = [](uint16_t addr) -> uint32_t {
    return (addr & 0x8000) ? 0x10000u + ((addr >> 5) & 0x3FF) : (addr & 0xFFFC);
  };
  std::vector<std::pair<uint64_t, uint32_t>> open_writes, open_reads;
  auto busy = [](const std::vector<std::pair<uint64_t, uint32_t>>& list, uint32_t key) {
    for (const auto& entry : list)
      if (entry.second == key) return true;
    return false;
  };
  auto retire = [](std::vector<std::pair<uint64_t, uint32_t>>& list,
                   const std::vector<Result>& done, size_t& seen) {
    for (; seen < done.size(); seen++)
      for (size_t i = 0; i < list.size(); i++)
        if (list[i].first == done[seen].id) {
          list.erase(list.begin() + i);
          break;
        }
  };
  size_t writes_seen = 0, reads_seen = 0;

  const int operations = 2500;
  int issued = 0;
  uint64_t watchdog = bench.cycle();
  while (issued < operations && env.error.empty()) {
    retire(open_writes, env.write_results, writes_seen);
    retire(open_reads, env.read_results, reads_seen);
    if (open_writes.size() + open_reads.size() < 6 && bench.chance(0.5)) {
      uint16_t addr;
      bool is_write = bench.chance(0.6);
      int pick = bench.below(10);
      if (pick < 5) {
        addr = random_reg();
      } else {
        int slot = bench.below(4);
        int word = bench.chance(0.25) ? 7 : bench.below(7);
        addr = desc_addr(slot, word);
      }
      uint32_t key = key_of(addr);
      bool stats_read = !is_write && RegModel::stats_addr(addr);
      if (is_write && !busy(open_reads, key)) {
        uint32_t data = (addr & 0x8000) ? bench.word() : random_value(addr);
        uint64_t id = env.axil.write(addr, data, random_strb());
        open_writes.push_back({id, key});
        issued++;
      } else if (!is_write && !busy(open_writes, key) && !stats_read) {
        uint64_t id = env.axil.read(addr);
        open_reads.push_back({id, key});
        issued++;
      }
    }
    env.step();
    if (bench.cycle() - watchdog > 400000) {
      env.fail("random traffic watchdog");
      break;
    }
  }
  for (int k = 0; k < kNumL1; k++) env.l1[k].rate = 0.0;
  env.drain();

  // final state
  env.axil.b_rate = env.axil.r_rate = 1.0;
  for (int c = 0; c < kNumCtx; c++)
    for (int w = 0; w < 6; w++) env.read(ctx_addr(c, 4 * w));
  for (uint16_t addr : {kControl, kErrIrqEn, kBeatCap, kScrubRate}) env.read(addr);
  uint32_t expected_err = env.model.err_status;
  expect_read(env, kErrStatus, expected_err);
  for (int slot = 0; slot < 4; slot++)
    for (int w = 0; w < 8; w++) env.read(desc_addr(slot, w));
  env.idle(2);
  check_cfg(env);
  tally.record("random_seed" + std::to_string(seed) + " (" + std::to_string(issued) + " operations)",
               env.error.empty(), env.error);
  return env.error.empty();
}

StatEvents random_events(Env& env) {
  Bench& bench = env.bench;
  StatEvents e;
  for (int k = 0; k < kNumL1; k++) {
    if (bench.chance(0.7)) e.l1_valid |= 1u << k;
    e.l1_ctx[k] = bench.below(kNumCtx);
    e.l1_hits[k] = bench.below(5);
    e.l1_misses[k] = bench.below(5 - e.l1_hits[k]);
  }
  for (int p = 0; p < kNumSlice; p++) {
    int outcome = bench.below(3);
    if (outcome == 1) e.l2_hit |= 1u << p;
    if (outcome == 2) e.l2_miss |= 1u << p;
    e.l2_ctx[p] = bench.below(kNumCtx);
    if (bench.chance(0.6)) e.beat |= 1u << p;
    e.beat_ctx[p] = bench.below(kNumCtx);
  }
  e.blocked = bench.word() & bench.word();
  return e;
}

bool compare_counters(Env& env) {
  bool ok = true;
  for (int c = 0; c < kNumCtx; c++)
    for (int kind = 0; kind < 6; kind++) {
      uint64_t seen = read_counter(env, c, kind);
      uint64_t expected = env.stats.get(c, kind);
      if (seen != expected) {
        env.fail("counter ctx " + std::to_string(c) + " kind " + std::to_string(kind) + " " +
                 hex(seen) + " expected " + hex(expected));
        ok = false;
      }
    }
  return ok;
}

bool test_statistics(Tally& tally) {
  Env env(8);
  env.start();
  env.stat_source = [](Env& e, StatEvents& events) { events = random_events(e); };
  env.idle(5000);
  env.stat_source = nullptr;
  env.idle(4);
  compare_counters(env);

  // clear
  expect_write(env, kStatsCtrl, 1, 0xF, kOkay);
  env.stats.reset();
  env.idle(4);
  compare_counters(env);
  // a zero write clears nothing
  env.stat_source = [](Env& e, StatEvents& events) { events = random_events(e); };
  env.idle(300);
  env.stat_source = nullptr;
  env.idle(4);
  expect_write(env, kStatsCtrl, 0, 0xF, kOkay);
  env.idle(4);
  compare_counters(env);

  // reads during traffic, then the totals
  env.stat_source = [](Env& e, StatEvents& events) { events = random_events(e); };
  for (int i = 0; i < 20; i++) env.read(stat_addr(i % kNumCtx, 4, false));
  env.stat_source = nullptr;
  env.idle(4);
  compare_counters(env);
  tally.record("statistics", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_capture_and_saturation(Tally& tally) {
  Env env(9);
  env.start();
  // fill bytes of context 2 just below a carry into the high word
  preset_counter(env, 2, 4, 0xFFFFFF00ull);
  env.idle(1);
  expect_read(env, stat_addr(2, 4, false), 0xFFFFFF00u);
  env.stat_source = [](Env&, StatEvents& e) {
    e.beat = 0xF;
    for (int p = 0; p < kNumSlice; p++) e.beat_ctx[p] = 2;
  };
  env.idle(10);
  env.stat_source = nullptr;
  env.idle(4);
  if (env.stats.get(2, 4) <= 0xFFFFFFFFull) env.fail("stimulus did not carry");
  // the next high read returns the captured word, other counters read live
  expect_read(env, stat_addr(3, 4, true), 0);
  expect_read(env, stat_addr(2, 4, true), 0);
  uint64_t now = env.stats.get(2, 4);
  expect_read(env, stat_addr(2, 4, false), static_cast<uint32_t>(now));
  expect_read(env, stat_addr(2, 4, true), static_cast<uint32_t>(now >> 32));

  // saturation
  preset_counter(env, 3, 1, StatsModel::kMax - 5);
  env.stat_source = [](Env&, StatEvents& e) {
    e.l1_valid = 0xFF;
    for (int k = 0; k < kNumL1; k++) {
      e.l1_ctx[k] = 3;
      e.l1_misses[k] = 4;
    }
  };
  env.idle(3);
  env.stat_source = nullptr;
  env.idle(4);
  if (env.stats.get(3, 1) != StatsModel::kMax) env.fail("model did not saturate");
  expect_read(env, stat_addr(3, 1, false), 0xFFFFFFFFu);
  expect_read(env, stat_addr(3, 1, true), 0xFFFFu);

  // a translation counter saturates in the same array, its neighbours stay put
  preset_counter(env, 6, 6, StatsModel::kMax - 2);
  env.stat_source = [](Env&, StatEvents& e) {
    e.walk = 0xF;
    for (int p = 0; p < kNumSlice; p++) e.walk_ctx[p] = 6;
  };
  env.idle(2);
  env.stat_source = nullptr;
  env.idle(4);
  if (env.stats.get(6, 6) != StatsModel::kMax) env.fail("model did not saturate walks");
  if (read_counter(env, 6, 6) != env.stats.get(6, 6)) env.fail("walk counter did not saturate");
  for (int kind : {5, 7})
    if (read_counter(env, 6, kind) != env.stats.get(6, kind)) env.fail("neighbour of walk counter changed");
  tally.record("capture_and_saturation", env.error.empty(), env.error);
  return env.error.empty();
}

// invalidation handshake, fault record and translation counters
bool test_translation(Tally& tally) {
  Env env(11);
  env.start();
  auto b_latency = [&](uint16_t addr, uint32_t data, uint8_t strb) -> uint64_t {
    uint64_t begin = env.cycle();
    expect_write(env, addr, data, strb, kOkay);
    return env.cycle() - begin;
  };

  // settings reach the slices with the pulse, B waits for the slowest slice
  const int delays[kNumSlice] = {3, 0, 7, 1};
  for (int p = 0; p < kNumSlice; p++) env.inval_delay[p] = delays[p];
  uint64_t pulses = env.inval_pulses;
  uint64_t quick = b_latency(kXlateInval, 0, 0xF);
  if (env.inval_pulses != pulses) env.fail("a zero mask sent a pulse");
  b_latency(ctx_addr(3, kXlate), 0xABCDE7FF, 0xF);
  b_latency(ctx_addr(3, kXlateHi), 0x1C5, 0x1);
  expect_read(env, ctx_addr(3, kXlate), 0xABCDE001);
  expect_read(env, ctx_addr(3, kXlateHi), 0xC5);
  check_cfg(env);
  uint64_t slow = b_latency(kXlateInval, 0xA5, 0xF);
  if (slow < quick + 8) env.fail("invalidating write answered in " + std::to_string(slow) + " clocks");
  // any strobe of XLATE invalidates, and a mask without strobe 0 does not
  b_latency(ctx_addr(3, kXlate), 0, 0x0);
  b_latency(kXlateInval, 0xFF, 0xE);
  if (env.inval_pulses != pulses + 4) env.fail("pulse count " + std::to_string(env.inval_pulses - pulses));
  expect_read(env, ctx_addr(3, kXlate), 0xABCDE001);
  check_cfg(env);

  // reads are served while an invalidation waits
  for (int p = 0; p < kNumSlice; p++) env.inval_delay[p] = 15;
  uint64_t write_id = env.axil.write(kXlateInval, 0x01);
  env.idle(3);
  Result r = env.read(ctx_addr(3, kXlateHi));
  Result w = env.wait_write(write_id);
  if (r.resp != kOkay || r.data != 0xC5 || r.cycle >= w.cycle) env.fail("read waited for an invalidation");
  for (int p = 0; p < kNumSlice; p++) env.inval_delay[p] = 0;
  b_latency(ctx_addr(3, kXlate), 0, 0xF);
  b_latency(ctx_addr(3, kXlateHi), 0, 0xF);
  check_cfg(env);

  // the first fault is kept, the lowest slice of a clock wins
  expect_write(env, kErrIrqEn, 1u << kErrXlate, 0xF, kOkay);
  env.stat_source = [](Env&, StatEvents& e) {
    e.fault = 0x6;
    e.fault_ctx[1] = 5;
    e.fault_page[1] = 0x123456;
    e.fault_kind[1] = 1;
    e.fault_ctx[2] = 2;
    e.fault_page[2] = 0xABCDEF;
    e.fault_kind[2] = 2;
  };
  env.step();
  env.stat_source = [](Env&, StatEvents& e) {
    e.fault = 0x1;
    e.fault_ctx[0] = 7;
    e.fault_page[0] = 0x777777;
  };
  env.step();
  env.stat_source = nullptr;
  env.idle(4);
  if (!env.dut()->irq) env.fail("irq missing after a fault");
  const uint32_t first = 0x80000000u | (1u << 28) | (5u << 24) | 0x123456;
  expect_read(env, kXlateFault, first);
  expect_read(env, kErrStatus, 1u << kErrXlate);
  expect_write(env, kErrStatus, 1u << kErrXlate, 0xF, kOkay);
  expect_read(env, kXlateFault, first & 0x7FFFFFFF);
  expect_read(env, kErrStatus, 0);
  env.stat_source = [](Env&, StatEvents& e) {
    e.fault = 0x8;
    e.fault_ctx[3] = 1;
    e.fault_page[3] = 0xFEDCBA;
    e.fault_kind[3] = 0;
  };
  env.step();
  env.stat_source = nullptr;
  env.idle(4);
  expect_read(env, kXlateFault, 0x80000000u | (1u << 24) | 0xFEDCBA);
  expect_read(env, kErrStatus, 1u << kErrXlate);

  // walks and faults per context
  env.stat_source = [](Env& e, StatEvents& events) {
    Bench& bench = e.bench;
    for (int p = 0; p < kNumSlice; p++) {
      if (bench.chance(0.5)) events.walk |= 1u << p;
      events.walk_ctx[p] = bench.below(kNumCtx);
      if (bench.chance(0.2)) events.fault |= 1u << p;
      events.fault_ctx[p] = bench.below(kNumCtx);
      events.fault_page[p] = bench.word() & 0xFFFFFF;
      events.fault_kind[p] = bench.below(3);
    }
  };
  env.idle(2000);
  env.stat_source = nullptr;
  env.idle(4);
  for (int c = 0; c < kNumCtx; c++)
    for (int kind = 6; kind < kStatKinds; kind++) {
      uint64_t seen = read_counter(env, c, kind);
      if (seen != env.stats.get(c, kind) || seen == 0)
        env.fail("counter ctx " + std::to_string(c) + " kind " + std::to_string(kind) + " " + hex(seen) +
                 " expected " + hex(env.stats.get(c, kind)));
    }
  expect_write(env, kStatsCtrl, 1, 0xF, kOkay);
  env.idle(4);
  if (read_counter(env, 4, 7) != 0) env.fail("translation counter not cleared");
  tally.record("translation", env.error.empty(), env.error);
  return env.error.empty();
}

bool test_reset_under_traffic(Tally& tally) {
  Env env(10);
  env.start();
  for (int k = 0; k < kNumL1; k++) {
    env.l1[k].slots = {0, 1};
    env.l1[k].rate = 0.5;
  }
  env.axil.b_rate = 0.5;
  expect_write(env, desc_addr(0, 6), 0x1234, 0xF, kOkay);
  expect_write(env, desc_addr(0, 7), 0x9, 0xF, kOkay);
  expect_write(env, ctx_addr(2, kWeight), 7, 0xF, kOkay);
  for (int i = 0; i < 6; i++) {
    env.axil.write(desc_addr(1, i), env.bench.word());
    env.axil.read(ctx_addr(2, kWeight));
  }
  env.axil.write(desc_addr(1, 7), 3);
  env.stat_source = [](Env& e, StatEvents& events) { events = random_events(e); };
  env.idle(7);

  // reset in mid-traffic, then offer transfers from the first clock
  env.stat_source = nullptr;
  env.start(3);
  uint64_t write_id = env.axil.write(ctx_addr(4, kWeight), 9);
  uint64_t read_id = env.axil.read(kId);
  env.step();
  if (!env.dut()->enable) env.fail("enable dropped");
  Result w = env.wait_write(write_id);
  Result r = env.wait_read(read_id);
  if (w.resp != kOkay || r.resp != kOkay || r.data != kBlockId) env.fail("first access after reset");
  for (auto& agent : env.l1) agent.rate = 0.0;
  env.drain();

  // a transfer held from reset is taken in the first enabled clock
  env.assert_reset(true);
  env.axil.clear();
  env.model.reset();
  env.stats.reset();
  for (auto& agent : env.l1) {
    agent.active = false;
    agent.pending.clear();
  }
  env.idle(2);
  env.axil.read(kBeatCap);
  env.assert_reset(false);
  uint64_t first_enable = 0;
  uint64_t ar_cycle = 0;
  for (int i = 0; i < 3000 && ar_cycle == 0; i++) {
    if (env.dut()->enable && first_enable == 0) first_enable = env.cycle();
    env.step();
    if (!env.axil.reads.empty()) ar_cycle = env.axil.reads.front().ar_cycle;
  }
  if (first_enable == 0 || ar_cycle != first_enable)
    env.fail("read held from reset taken at " + std::to_string(ar_cycle) + ", enable at " +
             std::to_string(first_enable));
  env.drain();

  for (int w2 = 0; w2 < 8; w2++) expect_read(env, desc_addr(0, w2), 0);
  expect_read(env, ctx_addr(2, kWeight), 1);
  for (int c = 0; c < kNumCtx; c++)
    for (int kind = 0; kind < kStatKinds; kind++) {
      if (read_counter(env, c, kind) != 0) env.fail("counter not cleared by reset");
    }
  env.l1[0].slots = {0};
  env.l1[0].rate = 1.0;
  env.idle(4);
  env.l1[0].rate = 0.0;
  env.drain();
  check_cfg(env);
  tally.record("reset_under_traffic", env.error.empty(), env.error);
  return env.error.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  test_reset_values(tally);
  test_register_rules(tally);
  test_unmapped_and_irq(tally);
  test_staged_commit(tally);
  test_second_slot(tally);
  test_commit_hold(tally);
  test_hold_without_version(tally);
  test_back_to_back(tally);
  test_refill_throughput(tally);
  for (uint32_t seed : kSeeds) test_refill_race(tally, seed);
  for (uint32_t seed : kSeeds) test_random(tally, seed);
  test_statistics(tally);
  test_capture_and_saturation(tally);
  test_translation(tally);
  test_reset_under_traffic(tally);
  return tally.finish();
}
