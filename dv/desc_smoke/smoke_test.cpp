#include "desc_env.h"

using namespace desc;

namespace {

void expect(Env& env, bool ok, const std::string& what) {
  if (!ok) env.fail(what);
}

void expect_read(Env& env, uint16_t addr, uint32_t value, uint8_t resp = kOkay) {
  Result r = env.read(addr);
  expect(env, r.resp == resp && (resp != kOkay || r.data == value),
         "read " + hex(addr) + " = " + hex(r.data) + " resp " + std::to_string(r.resp));
}

void expect_write(Env& env, uint16_t addr, uint32_t data, uint8_t strb, uint8_t resp) {
  Result r = env.write(addr, data, strb);
  expect(env, r.resp == resp, "write " + hex(addr) + " resp " + std::to_string(r.resp));
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tally tally;
  Env env(11);
  env.start();
  tally.record("init", env.error.empty(), env.error);

  // reset values
  expect_read(env, kId, 0x43544331);
  expect_read(env, kStatus, 1);
  expect_read(env, kBeatCap, 128);
  expect_read(env, kScrubRate, 16);
  expect_read(env, ctx_addr(3, kQuota), 64);
  expect_read(env, ctx_addr(3, kTbDepth), 1024);
  expect_read(env, ctx_addr(7, kWayMask), 0xFFFF);
  tally.record("reset_values", env.error.empty(), env.error);

  // staged commit with byte strobes, broadcast ahead of B
  expect_write(env, desc_addr(17, 0), 0xAABBC000, 0xC, kOkay);
  expect_write(env, desc_addr(17, 3), 0x00000115, 0x3, kOkay);
  expect_write(env, desc_addr(17, 6), 0x11223344, 0x5, kOkay);
  expect_read(env, desc_addr(17, 0), 0);
  uint64_t bcasts = env.bcasts;
  expect_write(env, desc_addr(17, 7), 0x5C, 0x1, kOkay);
  expect(env, env.bcasts == bcasts + 1, "no broadcast");
  expect_read(env, desc_addr(17, 0), 0xAABB0000);
  expect_read(env, desc_addr(17, 3), 0x115);
  expect_read(env, desc_addr(17, 6), 0x00220044);
  expect_read(env, desc_addr(17, 7), 0x5C);
  tally.record("staged_commit", env.error.empty(), env.error);

  // second slot while the buffer holds words
  expect_write(env, desc_addr(17, 2), 0x40, 0xF, kOkay);
  expect_write(env, desc_addr(18, 2), 0x80, 0xF, kSlvErr);
  expect_write(env, desc_addr(17, 7), 0x5D, 0xF, kOkay);
  expect_read(env, desc_addr(17, 2), 0x40);
  expect_read(env, desc_addr(18, 2), 0);
  tally.record("second_slot", env.error.empty(), env.error);

  // refill answers carry the committed record
  env.l1[2].slots = {17};
  env.l1[5].slots = {18};
  env.l1[2].rate = env.l1[5].rate = 1.0;
  env.idle(3);
  env.l1[2].rate = env.l1[5].rate = 0.0;
  env.drain();
  expect(env, env.l1[2].answers > 0 && env.l1[5].answers > 0, "refill answers missing");
  tally.record("refill", env.error.empty(), env.error);

  // quota and floor rules
  expect_write(env, ctx_addr(0, kQuota), 8, 0xF, kOkay);
  expect_write(env, ctx_addr(0, kFloor), 9, 0xF, kSlvErr);
  expect_write(env, ctx_addr(0, kFloor), 8, 0xF, kOkay);
  expect_write(env, ctx_addr(1, kFloor), 50, 0xF, kOkay);
  expect_write(env, ctx_addr(2, kFloor), 2, 0xF, kSlvErr);
  expect_write(env, ctx_addr(0, kQuota), 7, 0xF, kSlvErr);
  expect_read(env, ctx_addr(0, kQuota), 8);
  expect_read(env, ctx_addr(2, kFloor), 0);
  tally.record("quota_floor", env.error.empty(), env.error);

  // sticky error bits and W1C
  expect_read(env, kErrStatus, 0x20);
  expect_write(env, kErrStatus, 0x20, 0xF, kOkay);
  expect_read(env, kErrStatus, 0);
  expect_read(env, 0x0040, 0, kSlvErr);
  expect_read(env, kErrStatus, 0x20);
  tally.record("err_status_w1c", env.error.empty(), env.error);
  return tally.finish();
}
