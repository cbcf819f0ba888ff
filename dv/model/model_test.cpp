#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "axi_mem.h"
#include "lossless.h"
#include "mem_image.h"
#include "page_table.h"
#include "reference.h"
#include "registers.h"
#include "results.h"
#include "surface.h"

using namespace ctc;

namespace {

std::string failure;

bool check(bool condition, const std::string& what) {
  if (!condition && failure.empty()) failure = what;
  return condition;
}

void random_tile(std::mt19937& random, uint8_t raw[kTileBytes], const uint8_t width[4]) {
  uint8_t base[4];
  for (int c = 0; c < 4; c++) base[c] = static_cast<uint8_t>(random());
  for (int texel = 0; texel < kTileTexels; texel++) {
    for (int c = 0; c < 4; c++) {
      uint32_t residual = width[c] ? random() & ((1u << width[c]) - 1) : 0;
      raw[4 * texel + c] = static_cast<uint8_t>(base[c] + residual);
    }
  }
}

// codec

bool codec_round_trip() {
  std::mt19937 random(7);
  int codes[16] = {};
  for (int trial = 0; trial < 20000; trial++) {
    uint8_t width[4];
    for (auto& w : width) w = static_cast<uint8_t>(random() % 9);
    uint8_t raw[kTileBytes];
    random_tile(random, raw, width);
    uint32_t clear = random();
    if (trial % 50 == 0) {
      for (int texel = 0; texel < kTileTexels; texel++) std::memcpy(raw + 4 * texel, &clear, 4);
    }

    EncodedTile tile = encode_tile(raw, clear, static_cast<uint8_t>(random()));
    codes[tile.code]++;
    check(tile.payload.size() == code_read_bytes(tile.code), "payload length differs from the code");

    // the code the format prescribes
    bool constant = true;
    for (int texel = 0; texel < kTileTexels; texel++) constant &= std::memcmp(raw + 4 * texel, &clear, 4) == 0;
    uint8_t low[4] = {255, 255, 255, 255};
    uint8_t high[4] = {0, 0, 0, 0};
    for (int texel = 0; texel < kTileTexels; texel++) {
      for (int c = 0; c < 4; c++) {
        low[c] = std::min(low[c], raw[4 * texel + c]);
        high[c] = std::max(high[c], raw[4 * texel + c]);
      }
    }
    uint8_t needed[4];
    for (int c = 0; c < 4; c++) {
      int bits = 0;
      while ((high[c] - low[c]) >> bits) bits++;
      needed[c] = static_cast<uint8_t>(bits);
    }
    size_t size = coded_size(needed);
    uint8_t expected = constant ? 0 : size > 224 ? 8 : static_cast<uint8_t>((size + 31) / 32);
    if (!check(tile.code == expected, "trial " + std::to_string(trial) + ": code " + std::to_string(tile.code) +
                                          ", expected " + std::to_string(expected))) {
      return false;
    }

    uint8_t decoded[kTileBytes];
    if (!check(decode_tile(tile.code, tile.payload.data(), tile.payload.size(), clear, decoded),
               "decode error on an encoded tile") ||
        !check(std::memcmp(decoded, raw, kTileBytes) == 0, "round trip differs, trial " + std::to_string(trial))) {
      return false;
    }
  }
  for (int code = 0; code <= 8; code++) check(codes[code] > 0, "code " + std::to_string(code) + " never chosen");
  return failure.empty();
}

bool codec_boundaries() {
  std::mt19937 random(11);
  uint8_t raw[kTileBytes];

  // 27 bits per texel is 222 bytes, code 7; 28 bits is 230 bytes, raw
  uint8_t edge[4] = {8, 8, 8, 3};
  check(coded_size(edge) == 222, "coded size of widths 8,8,8,3");
  uint8_t past[4] = {8, 8, 8, 4};
  check(coded_size(past) == 230, "coded size of widths 8,8,8,4");
  uint8_t none[4] = {0, 0, 0, 0};
  check(coded_size(none) == 6, "coded size of a header alone");
  uint8_t sizes[4][4] = {{1, 0, 0, 0}, {2, 1, 0, 0}, {3, 0, 0, 0}, {4, 4, 4, 4}};
  size_t expected_sizes[4] = {14, 30, 30, 134};
  for (int i = 0; i < 4; i++) check(coded_size(sizes[i]) == expected_sizes[i], "coded size table");

  for (auto& byte : raw) byte = static_cast<uint8_t>(random());
  for (int c = 0; c < 3; c++) {
    raw[c] = 0;
    raw[4 + c] = 255;
  }
  for (int texel = 0; texel < kTileTexels; texel++) raw[4 * texel + 3] &= 7;
  raw[3] = 0;
  raw[7] = 7;
  check(encode_tile(raw, 0).code == 7, "widths 8,8,8,3 not coded as 7");
  raw[7] = 8;
  check(encode_tile(raw, 0).code == 8, "widths 8,8,8,4 not raw");
  return failure.empty();
}

bool codec_hand_vectors() {
  // all widths 0: every texel is its base
  std::vector<uint8_t> payload(32, 0xEE);
  payload[0] = 0x11;
  payload[1] = 0x22;
  payload[2] = 0x33;
  payload[3] = 0x44;
  payload[4] = 0x00;
  payload[5] = 0x00;
  uint8_t decoded[kTileBytes];
  check(decode_tile(1, payload.data(), 32, 0, decoded), "decode of a header-only tile");
  for (int texel = 0; texel < kTileTexels; texel++) {
    check(decoded[4 * texel] == 0x11 && decoded[4 * texel + 3] == 0x44, "header-only tile texel");
  }

  // channel 0 one bit wide, odd texels one above the base, channel 1 four bits wide
  // holding 0xF on texel 0 and 0 elsewhere
  std::vector<uint8_t> stream(64, 0);
  stream[0] = 10;
  stream[1] = 20;
  stream[2] = 30;
  stream[3] = 40;
  stream[4] = 0x41;
  stream[5] = 0x00;
  // texel k occupies 5 bits from bit 48 + 5k: bit 0 channel 0, bits 1..4 channel 1
  for (int texel = 0; texel < kTileTexels; texel++) {
    uint32_t group = (texel & 1) | (texel == 0 ? 0xFu << 1 : 0);
    for (int bit = 0; bit < 5; bit++) {
      int position = 48 + 5 * texel + bit;
      if ((group >> bit) & 1) stream[position >> 3] |= static_cast<uint8_t>(1u << (position & 7));
    }
  }
  check(stream[6] == 0x3E && stream[7] == 0x80, "hand-packed stream bytes");
  check(decode_tile(2, stream.data(), 64, 0, decoded), "decode of the hand-packed stream");
  for (int texel = 0; texel < kTileTexels; texel++) {
    check(decoded[4 * texel] == 10 + (texel & 1), "hand-packed channel 0 of texel " + std::to_string(texel));
    check(decoded[4 * texel + 1] == (texel == 0 ? 35 : 20), "hand-packed channel 1 of texel " + std::to_string(texel));
    check(decoded[4 * texel + 2] == 30 && decoded[4 * texel + 3] == 40, "hand-packed channels 2 and 3");
  }

  // residuals wrap modulo 256
  std::vector<uint8_t> wrap(64, 0);
  wrap[0] = 250;
  wrap[4] = 0x04;
  for (int texel = 0; texel < kTileTexels; texel++) {
    int position = 48 + 4 * texel;
    wrap[position >> 3] |= static_cast<uint8_t>(0xF << (position & 7));
  }
  check(decode_tile(2, wrap.data(), 64, 0, decoded), "decode of a wrapping tile");
  check(decoded[0] == 9 && decoded[252] == 9, "250 + 15 does not wrap to 9");

  // constant tile takes the clear value, little-endian
  check(decode_tile(0, nullptr, 0, 0xA1B2C3D4, decoded), "decode of a constant tile");
  check(decoded[0] == 0xD4 && decoded[3] == 0xA1 && decoded[252] == 0xD4, "constant tile bytes");
  return failure.empty();
}

bool codec_errors() {
  std::vector<uint8_t> payload(256, 0);
  uint8_t decoded[kTileBytes];
  for (int code = 9; code < 16; code++) {
    check(!decode_tile(static_cast<uint8_t>(code), payload.data(), 256, 0, decoded),
          "reserved code " + std::to_string(code) + " decoded");
  }
  // width 9 in any channel
  for (int channel = 0; channel < 4; channel++) {
    std::vector<uint8_t> bad(96, 0);
    bad[4 + channel / 2] = static_cast<uint8_t>(9 << (4 * (channel & 1)));
    check(!decode_tile(3, bad.data(), 96, 0, decoded), "width 9 of channel " + std::to_string(channel) + " decoded");
  }
  // payload larger than its code: widths 2,3,1,0 need 54 bytes
  CodedHeader header;
  header.width[0] = 2;
  header.width[1] = 3;
  header.width[2] = 1;
  uint8_t raw[kTileBytes] = {};
  std::vector<uint8_t> stream = pack_payload(header, raw, 64);
  check(coded_size(header.width) == 54, "size of widths 2,3,1,0");
  check(!decode_tile(1, stream.data(), 32, 0, decoded), "54-byte payload decoded under code 1");
  check(decode_tile(2, stream.data(), 64, 0, decoded), "54-byte payload refused under code 2");
  // widths 8 everywhere do not fit any code
  CodedHeader full;
  for (auto& w : full.width) w = 8;
  std::vector<uint8_t> wide = pack_payload(full, raw, 224);
  check(!decode_tile(7, wide.data(), 224, 0, decoded), "262-byte payload decoded under code 7");
  return failure.empty();
}

// layout and memory

bool layout() {
  Descriptor descriptor;
  descriptor.enable = true;
  descriptor.base = 0x12300010000ull & kAddressMask;
  descriptor.pitch = 2;
  descriptor.texel = 2;
  descriptor.meta = 0x4000;
  Location where = locate(descriptor, 5, 9);
  check(where.offset == 1024, "offset of (5,9)");
  check(where.tile == descriptor.base + 1024, "tile of (5,9)");
  check(where.line == 0 && where.half == 1, "line and half of (5,9)");
  check(where.sector == descriptor.base + 1024 + 64, "sector of (5,9)");
  check(where.byte_in_sector == 20, "byte of (5,9)");
  check(where.meta_byte == 0x4002 && where.meta_nibble == 0, "metadata of (5,9)");

  descriptor.texel = 3;
  where = locate(descriptor, 7, 6);
  check(where.offset == 256 && where.line == 1 && where.half == 1 && where.byte_in_sector == 40, "8-byte texel (7,6)");
  check(where.meta_nibble == 1 && where.meta_byte == 0x4000, "metadata nibble of the second tile");
  check(where.bank == ((where.sector >> 7) & 3), "bank");

  // base near the top of the address space wraps
  descriptor.base = 0xFFFFFFF000ull;
  descriptor.texel = 0;
  where = locate(descriptor, 8192, 0);
  check(where.tile == 0xF000, "tile address wraps at 2^40");

  check(slice_of(0x100) == 1 && slice_of(0x300) == 3 && slice_of(0x500) == 0 && slice_of(0x8000000000ull) == 2,
        "slice hash");
  for (uint64_t tile = 0; tile < 64; tile++) {
    check(slice_of(tile << 8) == slice_of((tile << 8) | 0x80), "both lines of a tile reach one slice");
  }
  check(tile_byte(5, 20) == 128 + 64 + 16 + 4, "sector-major tile byte");

  MemoryImage memory;
  check(memory.read_byte(0x1234) == MemoryImage::background(0x1234), "background byte");
  uint8_t block[8200];
  for (size_t i = 0; i < sizeof block; i++) block[i] = static_cast<uint8_t>(i * 7);
  memory.write(0xFFFFFFF000ull, sizeof block, block);
  uint8_t back[8200];
  memory.read(0xFFFFFFF000ull, sizeof back, back);
  check(std::memcmp(block, back, sizeof block) == 0, "image write and read across pages and the top of memory");
  check(memory.read_byte(0) == block[4096], "image wraps at 2^40");

  write_meta_code(memory, descriptor, 256, 9);
  write_meta_code(memory, descriptor, 0, 3);
  check(read_meta_code(memory, descriptor, 0) == 3 && read_meta_code(memory, descriptor, 256) == 9, "metadata nibbles");
  return failure.empty();
}

// register model

bool register_model() {
  RegisterModel model;
  check(model.read(reg::kId).data == kIdValue, "ID");
  check(model.read(reg::kBeatCap).data == 128 && model.read(reg::kScrubRate).data == 16, "reset values");
  check(model.read(reg::context(3, reg::kQuota)).data == 64, "quota reset");
  check(model.read(0x0028).resp == 2 && model.read(0x00FC).resp == 2, "unmapped reads");
  check(model.read(reg::stat(7, kXlateFaults) + 4).resp == 0 && model.read(reg::kXlateInval).data == 0, "mapped reads");

  // translation settings, each write invalidating its context
  RegisterAccess enable = model.write(reg::context(5, reg::kXlate), 0xABCDEFFF, 0xF);
  check(enable.resp == 0 && enable.invalidates == 0x20, "XLATE write");
  check(model.read(reg::context(5, reg::kXlate)).data == 0xABCDE001, "XLATE bits 11:1 read as zero");
  check(model.write(reg::context(5, reg::kXlateHi), 0x1234, 0xF).invalidates == 0x20, "XLATE_HI write");
  check(model.xlate_enable(5) && model.xlate_table(5) == 0x34ABCDE000ull && !model.xlate_enable(4), "table base");
  check(model.write(reg::kXlateInval, 0x1A5, 0xF).invalidates == 0xA5, "XLATE_INVAL mask");
  check(model.write(reg::kErrIrqEn, 0xFF, 0xF).resp == 0 && model.read(reg::kErrIrqEn).data == 0x7F, "ERR_IRQ_EN bits");

  check(model.write(reg::slot(3, kWordBaseLo), 0x12345FFF, 0xF).resp == 0, "stage slot 3");
  check(model.read(reg::slot(3, kWordBaseLo)).data == 0, "staged word visible");
  check(model.write(reg::slot(4, kWordPitch), 7, 0xF).resp == 2, "second slot staged");
  RegisterAccess alone = model.write(reg::slot(4, kWordVersion), 0x1FF, 0xF);
  check(alone.commit && alone.descriptor.version == 0xFF && alone.descriptor.pitch == 0, "version alone");
  check(model.staging_owner() == 3, "buffer lost to another slot's commit");
  check(model.write(reg::slot(3, kWordFormat), 0xFFFF, 0x1).resp == 0, "format byte 0");
  RegisterAccess commit = model.write(reg::slot(3, kWordVersion), 0x55, 0xE);
  check(commit.commit && commit.descriptor.base == 0x12345000 && commit.descriptor.version == 0, "commit");
  check(commit.descriptor.enable && commit.descriptor.texel == 3 && commit.descriptor.compressed &&
            commit.descriptor.context == 0,
        "format fields under a strobe");
  check(model.staging_owner() == -1, "buffer not emptied by the commit");
  check(model.write(reg::slot(4, kWordPitch), 7, 0xF).resp == 0, "staging after a commit");

  check(model.write(reg::context(0, reg::kFloor), 64, 0xF).resp == 2, "floors above 64 in total");
  check(model.write(reg::context(0, reg::kFloor), 57, 0xF).resp == 0, "floor 57 with seven others at one");
  check(model.write(reg::context(1, reg::kFloor), 2, 0xF).resp == 2, "floor sum 65");
  check(model.write(reg::context(0, reg::kQuota), 56, 0xF).resp == 2, "quota below floor");
  check(model.write(reg::kControl, 3, 0xF).resp == 2 && model.write(reg::kBeatCap, 513, 0xF).resp == 2, "ranges");
  return failure.empty();
}

// descriptor history

bool history() {
  MemoryImage memory;
  Reference reference(memory);
  reference.reset(10);
  Descriptor first;
  first.enable = true;
  first.version = 1;
  Descriptor second = first;
  second.version = 2;
  reference.commit(7, first, 50);
  reference.commit(7, second, 150);

  auto version = [&](uint64_t accepted) { return reference.in_force(7, accepted).descriptor.version; };
  check(version(20) == 0 && !reference.in_force(7, 20).descriptor.enable, "quad before the first commit");
  check(version(49) == 0 && version(50) == 1, "quads the clock before B and at B");
  check(version(149) == 1 && version(150) == 2 && version(400) == 2, "second commit");
  check(reference.in_force(7, 5).reset, "quad older than the reset record");
  check(!reference.commit(7, first, 149), "commit recorded before the last one");
  check(reference.history(7).size() == 3, "refused commit kept in the history");

  // a quad is matched against memory under one descriptor
  Descriptor raw;
  raw.enable = true;
  raw.base = 0x100000;
  raw.pitch = 1;
  raw.texel = 2;
  raw.version = 3;
  reference.commit(8, raw, 200);
  Quad quad;
  quad.slot = 8;
  quad.lane_valid = 0x5;
  quad.x[0] = 3;
  quad.y[0] = 2;
  quad.x[2] = 9;
  quad.y[2] = 7;
  auto fill = [&](const Descriptor& descriptor, int lane, QuadResponse* response) {
    memory.read(locate(descriptor, quad.x[lane], quad.y[lane]).sector, 64, response->data[lane]);
  };
  QuadResponse response;
  response.lane_valid = 0x5;
  fill(raw, 0, &response);
  fill(raw, 2, &response);
  std::string why;
  check(reference.check(quad, 210, 300, response, &why), "matching response refused: " + why);
  response.data[2][17] ^= 1;
  check(!reference.check(quad, 210, 300, response, &why), "wrong byte accepted");
  response.data[2][17] ^= 1;
  response.lane_error = 0x1;
  check(!reference.check(quad, 210, 300, response, &why), "error without cause accepted");
  response.lane_error = 0;
  Quad disabled = quad;
  disabled.slot = 9;
  response.lane_error = 0x5;
  check(reference.check(disabled, 210, 300, response, &why), "disabled slot error refused: " + why);
  response.lane_error = 0;

  // a later commit moves the slot to another base, and then to a third one
  Descriptor moved = raw;
  moved.base = 0x200000;
  moved.version = 4;
  Descriptor third = raw;
  third.base = 0x300000;
  third.version = 5;
  reference.commit(8, moved, 260);
  reference.commit(8, third, 261);
  QuadResponse old_data = response;
  QuadResponse new_data;
  new_data.lane_valid = 0x5;
  fill(moved, 0, &new_data);
  fill(moved, 2, &new_data);
  check(reference.check(quad, 259, 400, old_data, &why),
        "quad accepted the clock before B refused the old base: " + why);
  check(!reference.check(quad, 259, 400, new_data, &why), "quad accepted the clock before B took the new base");
  check(why.find("B at clock 260") != std::string::npos, "mismatch does not name the descriptor seen: " + why);
  check(reference.check(quad, 260, 261, new_data, &why), "quad accepted at B refused the new base: " + why);
  check(!reference.check(quad, 260, 400, old_data, &why), "quad accepted at B took the old base");
  check(!reference.check(quad, 210, 262, new_data, &why), "quad answered after B took a descriptor committed after it");

  // lanes under two descriptors
  QuadResponse mixed = old_data;
  std::memcpy(mixed.data[2], new_data.data[2], 64);
  check(!reference.check(quad, 259, 400, mixed, &why) && !reference.check(quad, 260, 400, mixed, &why),
        "lanes under two descriptors accepted");

  // an old descriptor held across a wrap of the version
  Descriptor wrapped = raw;
  for (int step = 1; step <= 256; step++) {
    wrapped.version = (third.version + step) & 0xFF;
    wrapped.base = step == 256 ? 0x400000 : 0x300000;
    reference.commit(8, wrapped, 300 + step);
  }
  QuadResponse under_third;
  under_third.lane_valid = 0x5;
  fill(third, 0, &under_third);
  fill(third, 2, &under_third);
  check(reference.in_force(8, 299).descriptor.version == reference.in_force(8, 556).descriptor.version,
        "the wrap does not end at the version taken");
  check(reference.check(quad, 299, 900, under_third, &why), "quad held across the wrap refused its own base: " + why);
  check(!reference.check(quad, 556, 900, under_third, &why), "quad after the wrap took the base of the old version");
  return failure.empty();
}

// lane errors from failing reads

bool read_errors() {
  MemoryImage image;
  AxiMemory memory(image, 4, "memory");
  memory.config.ar_ready_rate = 1.0;
  memory.config.beat_rate = 1.0;
  memory.config.latency_min = 100;
  memory.config.latency_max = 100;
  Reference reference(image);
  reference.watch(&memory);

  Descriptor raw;
  raw.enable = true;
  raw.base = 0x200000;
  raw.pitch = 1;
  raw.texel = 2;
  reference.commit(8, raw, 0);
  AxiErrorRule rule;
  rule.first = raw.base + 3 * kBeatBytes;
  rule.last = rule.first + kBeatBytes - 1;
  memory.add_error(rule);

  // one failing tile read issued in clock 1
  AxiAr ar;
  ar.valid = true;
  ar.addr = raw.base;
  ar.len = 7;
  memory.clock(0, ar, true);
  memory.clock(1, ar, true);
  ar.valid = false;
  for (uint64_t clock = 2; clock < 400 && !memory.idle(); clock++) memory.clock(clock, ar, true);
  if (!check(memory.error_reads().size() == 1, "the error rule did not fire")) return false;
  uint64_t finished = memory.error_reads()[0].finished;
  check(finished > 100 && finished < 400, "failing read finish clock " + std::to_string(finished));

  Quad quad;
  quad.slot = 8;
  quad.lane_valid = 0x1;
  quad.x[0] = 2;
  quad.y[0] = 1;
  QuadResponse failed;
  failed.lane_valid = 0x1;
  failed.lane_error = 0x1;
  std::string why;
  check(reference.check(quad, 50, 60, failed, &why, nullptr, 0), "error while the read was in flight refused: " + why);
  check(reference.check(quad, 20, finished + 40, failed, &why, nullptr, 0),
        "error of a quad accepted before the read ended refused: " + why);
  check(reference.check(quad, finished + 5, finished + 50, failed, &why, nullptr, 1),
        "first error of a port after the read refused: " + why);
  check(!reference.check(quad, finished + 51, finished + 80, failed, &why, nullptr, 1),
        "error accepted after an earlier error answer of the same port and line");
  check(reference.check(quad, finished + 51, finished + 80, failed, &why, nullptr, 2),
        "first error of another port refused: " + why);
  check(!reference.check(quad, 0, 0, failed, &why, nullptr, 3), "error answered before the read was issued accepted");

  // the error bit of an invalid lane
  QuadResponse good;
  good.lane_valid = 0x1;
  image.read(locate(raw, 2, 1).sector, kSectorBytes, good.data[0]);
  check(reference.check(quad, finished + 100, finished + 150, good, &why, nullptr, 0), "clean read refused: " + why);
  good.lane_error = 0x4;
  check(!reference.check(quad, finished + 100, finished + 150, good, &why, nullptr, 0),
        "lane_error of an invalid lane accepted");
  return failure.empty();
}

// page tables

bool page_tables() {
  MemoryImage memory;
  PageTables tables(memory);
  const uint64_t root = 0x10000000;
  const uint64_t level2 = 0x10010000;
  const uint64_t virtual_page = 0x3456780000ull;
  const uint64_t page = 0x00AB450000ull;
  tables.clear_table(root, 5);
  tables.clear_table(level2, 5);

  Walk walk = tables.walk(root, virtual_page + 0x1234, 10);
  check(walk.result == WalkResult::kLevel1Fault, "empty level-1 table");
  check(walk.level1_entry == root + 8 * 0x345, "level-1 entry address " + std::to_string(walk.level1_entry));
  tables.map_table(root, virtual_page, level2, 20);
  walk = tables.walk(root, virtual_page + 0x1234, 20);
  check(walk.result == WalkResult::kLevel2Fault, "empty level-2 table");
  check(walk.level2_entry == level2 + 8 * 0x678, "level-2 entry address " + std::to_string(walk.level2_entry));
  tables.map_page(level2, virtual_page, page, 30);
  walk = tables.walk(root, virtual_page + 0xFF00, 30);
  check(walk.result == WalkResult::kMapped && walk.address == page + 0xFF00, "mapped tile address");
  check(tables.walk(root, virtual_page + 0x10000, 30).fault(), "next page mapped by the same entry");

  // entries as written to memory, little endian, other bits ignored
  uint64_t stored = 0;
  for (int i = 0; i < 8; i++) stored |= uint64_t(memory.read_byte(level2 + 8 * 0x678 + i)) << (8 * i);
  check(stored == (page | 1), "level-2 entry in memory");
  check(walk_beat(level2 + 8 * 0x67B) == level2 + 0x33C0, "walk beat of an entry");
  tables.write_entry(level2 + 8 * 0x678, page | 0xFFFF00000000FFFEull | 1, 40);
  check(tables.walk(root, virtual_page, 40).address == page,
        "bits above 39 or below 16 of a page entry used");

  // earlier clocks and the walks of a window
  check(tables.walk(root, virtual_page, 19).result == WalkResult::kLevel1Fault, "walk before the level-1 write");
  check(tables.walk(root, virtual_page, 29).result == WalkResult::kLevel2Fault, "walk before the level-2 write");
  std::vector<Walk> walks;
  tables.walks(root, virtual_page, 25, 35, &walks);
  check(walks.size() == 2 && walks[0].result == WalkResult::kLevel2Fault && walks[1].address == page,
        "walks of a window across a level-2 write");
  walks.clear();
  tables.walks(root, virtual_page, 10, 15, &walks);
  check(walks.size() == 1 && walks[0].result == WalkResult::kLevel1Fault, "walks of a window without a write");
  walks.clear();
  tables.walks(root, virtual_page, 10, 100, &walks);
  check(walks.size() == 4, std::to_string(walks.size()) + " walks across every write");
  return failure.empty();
}

// lanes of translated contexts

bool translation() {
  MemoryImage image;
  PageTables tables(image);
  AxiMemory memory(image, 6, "memory");
  memory.config.ar_ready_rate = 1.0;
  memory.config.beat_rate = 1.0;
  memory.config.latency_min = 100;
  memory.config.latency_max = 100;
  Reference reference(image);
  reference.watch(&memory);
  reference.attach(&tables);
  reference.reset(0);

  const int context = 3;
  const uint64_t root = 0x20000000;
  const uint64_t level2 = 0x20010000;
  const uint64_t first_page = 0x0012340000ull;
  const uint64_t second_page = 0x0056780000ull;
  tables.clear_table(root, 1);
  tables.clear_table(level2, 1);
  Descriptor raw;
  raw.enable = true;
  raw.base = 0xC000000000ull;
  raw.pitch = 1;
  raw.texel = 2;
  raw.context = context;
  reference.commit(8, raw, 2);
  for (uint64_t i = 0; i < 2 * kXlatePageBytes; i++) {
    image.write_byte(first_page + i, static_cast<uint8_t>(i * 7 + 1));
    image.write_byte(second_page + i, static_cast<uint8_t>(i * 13 + 5));
  }

  Quad quad;
  quad.slot = 8;
  quad.lane_valid = 0x1;
  quad.x[0] = 5;
  quad.y[0] = 6;
  Location where = locate(raw, 5, 6);
  QuadResponse first;
  first.lane_valid = 0x1;
  image.read(first_page + (where.sector & (kXlatePageBytes - 1)), kSectorBytes, first.data[0]);
  QuadResponse second = first;
  image.read(second_page + (where.sector & (kXlatePageBytes - 1)), kSectorBytes, second.data[0]);
  QuadResponse untranslated = first;
  image.read(where.sector, kSectorBytes, untranslated.data[0]);
  QuadResponse failed;
  failed.lane_valid = 0x1;
  failed.lane_error = 0x1;
  std::string why;

  // translation off reads the base as physical
  check(reference.check(quad, 10, 20, untranslated, &why), "untranslated read refused: " + why);
  check(!reference.check(quad, 10, 20, failed, &why), "error accepted with translation off");

  // on, with a level-1 fault, then a level-2 fault, then mapped
  reference.set_translation(context, true, root, 100, 95);
  check(reference.translating(context, 100) && !reference.translating(context, 99), "enable at B");
  check(reference.check(quad, 99, 120, untranslated, &why), "quad accepted before the enable refused: " + why);
  check(!reference.check(quad, 100, 120, untranslated, &why), "quad accepted at the enable read untranslated");
  check(reference.check(quad, 100, 120, failed, &why), "level-1 fault without an error: " + why);
  tables.map_table(root, raw.base, level2, 130);
  reference.invalidate(1u << context, 140, 135);
  check(reference.check(quad, 140, 150, failed, &why), "level-2 fault without an error: " + why);
  check(!reference.check(quad, 140, 150, first, &why), "data of a page not yet mapped");
  tables.map_page(level2, raw.base, first_page, 160);
  reference.invalidate(1u << context, 170, 165);
  check(reference.check(quad, 170, 200, first, &why), "mapped page refused: " + why);
  check(!reference.check(quad, 170, 200, failed, &why), "error accepted for a mapped page");
  check(!reference.check(quad, 170, 200, second, &why), "data of another page accepted");
  check(!reference.check(quad, 170, 200, untranslated, &why), "untranslated data accepted with translation on");

  // a remap is certain only from the B of the invalidation that follows it
  tables.map_page(level2, raw.base, second_page, 300);
  check(reference.check(quad, 310, 320, first, &why), "old page before the invalidation refused: " + why);
  check(reference.check(quad, 310, 320, second, &why), "new page before the invalidation refused: " + why);
  reference.invalidate(1u << context, 350, 340);
  check(reference.check(quad, 349, 360, first, &why), "old page of a quad accepted before B refused: " + why);
  check(reference.check(quad, 350, 360, second, &why), "new page at B refused: " + why);
  check(!reference.check(quad, 350, 360, first, &why), "old page accepted for a quad accepted at B");

  // another context keeps its own settings
  Descriptor other = raw;
  other.context = 4;
  reference.commit(9, other, 2);
  Quad other_quad = quad;
  other_quad.slot = 9;
  check(reference.check(other_quad, 400, 410, untranslated, &why), "another context translated: " + why);

  // a failing walk read excuses the lanes waiting on it
  tables.map_page(level2, raw.base, first_page, 500);
  reference.invalidate(1u << context, 520, 510);
  AxiErrorRule rule;
  rule.first = walk_beat(level2_entry_address(level2, raw.base));
  rule.last = rule.first + kBeatBytes - 1;
  memory.add_error(rule);
  AxiAr ar;
  ar.valid = true;
  ar.addr = rule.first;
  ar.len = 0;
  memory.clock(600, ar, true);
  memory.clock(601, ar, true);
  ar.valid = false;
  for (uint64_t clock = 602; clock < 900 && !memory.idle(); clock++) memory.clock(clock, ar, true);
  if (!check(memory.error_reads().size() == 1, "the walk read error rule did not fire")) return false;
  uint64_t finished = memory.error_reads()[0].finished;
  check(reference.check(quad, 590, finished + 10, failed, &why, nullptr, 0),
        "error of a lane whose walk read failed refused: " + why);
  check(!reference.check(quad, finished + 200, finished + 300, failed, &why, nullptr, 0),
        "error of a lane accepted long after the failed walk read");

  // turned off again, with a quad in flight across the write
  reference.set_translation(context, false, root, 1000, 990);
  check(reference.check(quad, 995, 1010, first, &why) && reference.check(quad, 995, 1010, untranslated, &why),
        "quad in flight across the disable refused: " + why);
  check(!reference.check(quad, 1000, 1010, first, &why), "translated data accepted after the disable");
  return failure.empty();
}

// memory model

bool axi_memory() {
  MemoryImage image;
  AxiMemory memory(image, 5, "memory");
  memory.config.beat_cap = 64;
  std::mt19937 random(3);
  std::map<uint32_t, std::deque<std::pair<uint64_t, uint64_t>>> waiting;  // id: (addr, issue clock)
  uint64_t reads = 0;
  uint64_t returned = 0;
  uint64_t errors = 0;
  bool interleaved = false;
  bool reordered = false;
  uint32_t previous_id = 99;
  bool previous_last = true;
  std::vector<uint64_t> completion_order;
  std::map<uint32_t, uint32_t> beat_count;

  memory.add_error({0x20000 + 0x40, 0x20000 + 0x5F, kRespDecErr, 1, -1});

  AxiAr ar;
  uint32_t outstanding = 0;
  for (uint64_t clock = 0; clock < 20000; clock++) {
    // master side
    if (!ar.valid && reads < 300 && random() % 4 == 0) {
      uint32_t id = random() % 16;
      if (waiting[id].empty()) {
        uint32_t beats = 1 + random() % 8;
        if (outstanding + beats <= 64) {
          ar.valid = true;
          ar.id = id;
          ar.addr = 0x20000 + uint64_t(random() % 32) * 256;
          ar.len = beats - 1;
        }
      }
    }
    const AxiR beat = memory.r();
    bool r_ready = random() % 5 != 0;
    bool ar_taken = ar.valid && memory.ar_ready();

    if (beat.valid && r_ready) {
      auto& queue = waiting[beat.id];
      if (!check(!queue.empty(), "beat for an ID without a read")) return false;
      uint64_t address = queue.front().first;
      uint32_t number = beat_count[beat.id]++;
      uint8_t expected[kBeatBytes];
      image.read(address + uint64_t(number) * kBeatBytes, kBeatBytes, expected);
      check(beat.resp != kRespOkay || std::memcmp(expected, beat.data, kBeatBytes) == 0, "beat data");
      check(clock >= queue.front().second + 100, "beat earlier than 100 clocks");
      if (beat.resp != kRespOkay) errors++;
      if (!previous_last && previous_id != beat.id) interleaved = true;
      previous_id = beat.id;
      previous_last = beat.last;
      returned++;
      outstanding--;
      if (beat.last) {
        completion_order.push_back(queue.front().second * 64 + beat.id);
        beat_count[beat.id] = 0;
        queue.pop_front();
      }
    }
    if (ar_taken) {
      waiting[ar.id].push_back({ar.addr, clock});
      outstanding += ar.len + 1;
      reads++;
    }
    memory.clock(clock, ar, r_ready);
    if (ar_taken) ar.valid = false;
    if (!check(memory.violation().empty(), memory.violation())) return false;
  }
  for (size_t i = 1; i < completion_order.size(); i++) {
    if (completion_order[i] < completion_order[i - 1]) reordered = true;
  }
  check(reads == 300 && memory.idle(), "reads left over: " + std::to_string(reads));
  check(returned == memory.beats_returned(), "beat count");
  check(errors == 1 && memory.error_reads().size() == 1, "error rule fired " + std::to_string(errors) + " times");
  check(memory.error_reads()[0].finished != UINT64_MAX, "error read finish clock");
  check(interleaved, "beats of different IDs never interleaved");
  check(reordered, "reads never returned out of order");
  check(memory.peak_beats() <= 64, "cap");

  // protocol checks
  auto violation = [&](AxiAr bad, uint32_t cap, bool again) {
    AxiMemory strict(image, 9, "strict");
    strict.config.ar_ready_rate = 1.0;
    strict.config.beat_cap = cap;
    strict.clock(0, AxiAr(), true);
    strict.clock(1, bad, true);
    if (again) strict.clock(2, bad, true);
    return !strict.violation().empty();
  };
  AxiAr good;
  good.valid = true;
  good.addr = 0x1000;
  good.len = 7;
  check(!violation(good, 256, false), "a good read flagged");
  AxiAr crossing = good;
  crossing.addr = 0x1F40;
  check(violation(crossing, 256, false), "4 KiB crossing not flagged");
  check(violation(good, 4, false), "beat cap not flagged");
  check(violation(good, 256, true), "ID reuse not flagged");
  AxiAr pair = good;
  pair.len = 0;
  AxiMemory paired(image, 9, "paired");
  paired.config.ar_ready_rate = 1.0;
  paired.clock(0, AxiAr(), true);
  paired.clock(1, pair, true);
  paired.clock(2, good, true);
  check(paired.violation().empty(), "metadata and tile reads under one ID flagged");
  AxiAr misaligned = good;
  misaligned.addr = 0x1010;
  check(violation(misaligned, 256, false), "misaligned address not flagged");
  AxiAr wrong_size = good;
  wrong_size.size = 4;
  check(violation(wrong_size, 256, false), "size not flagged");
  return failure.empty();
}

}  // namespace

int main(int argc, char** argv) {
  Verdict verdict;
  if (argc > 2 && std::string(argv[1]) == "--known" && !verdict.load(argv[2])) {
    std::printf("cannot read %s\n", argv[2]);
    return 1;
  }
  std::vector<std::pair<std::string, std::function<bool()>>> tests = {
      {"model-codec-round-trip", codec_round_trip}, {"model-codec-boundaries", codec_boundaries},
      {"model-codec-hand-vectors", codec_hand_vectors}, {"model-codec-errors", codec_errors},
      {"model-layout", layout}, {"model-registers", register_model},
      {"model-history", history}, {"model-read-errors", read_errors},
      {"model-axi-memory", axi_memory}, {"model-page-tables", page_tables},
      {"model-translation", translation},
  };
  for (auto& test : tests) {
    failure.clear();
    bool passed = test.second();
    verdict.record(test.first, passed && failure.empty(), failure);
  }
  return verdict.finish();
}
