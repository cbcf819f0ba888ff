#pragma once

#include <cstdint>

#include "harness.h"

struct Location {
  bool error = false;
  uint32_t first_beat = 0;
  uint32_t last_beat = 0;
};

// the locator of ctc_decomp_tb is combinational, so it is read back in the same clock
inline Location drive_locator(Bench& bench, uint32_t kind, uint32_t sector, uint32_t code, uint32_t widths) {
  Vdut* dut = bench.dut();
  dut->locate_kind = kind;
  dut->locate_sector = sector;
  dut->locate_code = code;
  dut->locate_widths = widths;
  bench.settle();
  Location location;
  location.error = dut->locate_error;
  location.first_beat = dut->locate_first_beat;
  location.last_beat = dut->locate_last_beat;
  return location;
}
