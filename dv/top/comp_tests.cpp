#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "top_env.h"
#include "top_tests.h"
#include "upscaler.h"

namespace top {

namespace {

constexpr int kFillLatency = 200;
constexpr double kFillCostTarget = 4.0;

// every tile written by the reference encoder, with constant, coded and raw tiles all present
void encode_surface(TopEnv& env, const Surface& surface) {
  uint32_t tiles_x = (surface.width * 4 + 31) / 32;
  uint32_t tiles_y = (surface.height + 7) / 8;
  for (uint32_t ty = 0; ty < tiles_y; ty++) {
    for (uint32_t tx = 0; tx < tiles_x; tx++) {
      int kind = (tx + ty) < 3 ? int(tx + ty) : int(env.below(6));
      write_tile(env, surface, tx, ty, kind);
    }
  }
}

Surface compressed_twin(TopEnv& env, const Surface& surface) {
  Surface twin = env.copy_layout(surface);
  twin.descriptor.meta = env.allocate(4096);
  env.add_coded_surface(twin);
  encode_surface(env, twin);
  return twin;
}

struct Figures {
  std::vector<int64_t> extra;

  double mean() const {
    if (extra.empty()) return 0.0;
    double sum = 0.0;
    for (auto value : extra) sum += double(value);
    return sum / double(extra.size());
  }
  int64_t maximum() const { return extra.empty() ? 0 : *std::max_element(extra.begin(), extra.end()); }
};

}  // namespace

// random traffic with compressed and raw slots side by side
bool test_random_compressed(TopEnv& env, const Options& options, std::string* why) {
  if (!env.start(6, true)) return settle(env, why);
  int profile = set_random_profile(env, options.seed);
  uint32_t largest = profile == 2 ? 384 : 144;

  std::vector<Surface> surfaces;
  std::set<uint32_t> slots;
  for (int index = 0; index < 6; index++) {
    uint32_t slot;
    do {
      slot = 2 + env.below(kNumSlots - 2);
    } while (slots.count(slot));
    slots.insert(slot);
    uint32_t width = 16 + env.below(index == 0 ? largest : 144);
    uint32_t height = 8 + env.below(index == 0 ? largest / 2 : 80);
    uint32_t context = env.below(kNumContexts);
    if (index % 2 == 0) {
      surfaces.push_back(compressed_surface(env, slot, width, height, context));
      encode_surface(env, surfaces.back());
    } else {
      surfaces.push_back(env.make_surface(slot, index == 1 ? 2 : env.below(4), width, height, context));
    }
    if (!env.commit(slot, surfaces.back().descriptor, true)) return settle(env, why);
  }
  // a compressed slot swapped between two encoded copies under traffic
  Surface twin = compressed_twin(env, surfaces[0]);

  uint32_t per_port = static_cast<uint32_t>(std::min<uint64_t>(options.quads, 1000));
  for (int k = 0; k < kPorts; k++) {
    for (uint32_t i = 0; i < per_port; i++) env.issue(k, random_quad(env, surfaces));
  }

  if (!swap_under_traffic(env, surfaces[0], twin)) return settle(env, why);
  print_coded_reads(env);

  // the quads held through the init walk name a slot not yet enabled
  uint32_t errors = read_errors(env);
  uint32_t allowed = (1u << kErrSlotDisabled) | (1u << kErrConfig);
  expect((errors & ~allowed) == 0, "ERR_STATUS " + hex(errors) + " with only valid tiles and no read error", why);
  return settle(env, why) && why->empty();
}

// the upscaler on compressed surfaces, encoded by the reference encoder at every publish
bool test_upscaler_compressed(TopEnv& env, const Options&, std::string* why) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(0.9, 0.8);

  Upscaler upscaler(env, {6, 7}, 24, 16, 1, true);
  if (!upscaler.configure()) return settle(env, why);

  std::vector<Surface> others = {env.make_surface(710, 1, 96, 32, 4), compressed_surface(env, 711, 32, 32, 5)};
  encode_surface(env, others[1]);
  for (const auto& surface : others) env.commit(surface.slot, surface.descriptor, true);

  for (int index = 0; index < 3 && env.ok(); index++) {
    for (int k = 0; k < 4; k++) {
      for (int i = 0; i < 200; i++) env.issue(k, random_quad(env, others));
    }
    if (!upscaler.frame(index)) break;
  }
  if (!env.drain()) return settle(env, why);

  uint64_t constant = upscaler.codes[kCodeConstant];
  uint64_t raw = upscaler.codes[kCodeRaw];
  uint64_t coded = 0;
  for (int code = 1; code < kCodeRaw; code++) coded += upscaler.codes[code];
  std::printf("%llu upscaler quads, tiles published as %llu constant, %llu coded and %llu raw, checksum %016llx\n",
              static_cast<unsigned long long>(upscaler.quads), static_cast<unsigned long long>(constant),
              static_cast<unsigned long long>(coded), static_cast<unsigned long long>(raw),
              static_cast<unsigned long long>(upscaler.checksum));
  print_coded_reads(env);
  expect(constant > 0 && coded > 0 && raw > 0, "the upscaler surfaces lack a constant, coded or raw tile", why);
  uint32_t errors = read_errors(env);
  expect(errors == 0, "ERR_STATUS " + hex(errors) + " after valid compressed tiles", why);
  return settle(env, why) && why->empty();
}

// both slots are bumped before every sample, so every line and metadata line misses again
bool test_fill_cost(TopEnv& env, const Options&, std::string* why) { return run_fill_cost(env, why, nullptr); }

bool run_fill_cost(TopEnv& env, std::string* why, const SurfacePrepare& prepare) {
  if (!env.start()) return settle(env, why);
  env.set_backpressure(1.0, 1.0);
  env.set_memory(kFillLatency, kFillLatency, 1.0, 1.0);

  Surface packed = compressed_surface(env, 420, 128, 64, 0);
  Surface plain = env.copy_layout(packed);
  plain.slot = 421;
  plain.descriptor.compressed = false;
  uint32_t tiles_x = 16;
  uint32_t tiles_y = 8;
  std::vector<uint8_t> codes;
  for (uint32_t ty = 0; ty < tiles_y; ty++) {
    for (uint32_t tx = 0; tx < tiles_x; tx++) {
      int kind = int((tx + 5 * ty) % 6);
      write_tile(env, packed, tx, ty, kind);
      uint64_t offset = tile_offset(packed.descriptor, tx, ty);
      uint8_t code = read_meta_code(env.memory, packed.descriptor, offset);
      uint8_t decoded[kTileBytes];
      std::vector<uint8_t> payload(kTileBytes);
      env.memory.read(packed.descriptor.base + offset, kTileBytes, payload.data());
      if (!decode_tile(code, payload.data(), kTileBytes, packed.descriptor.clear, decoded)) {
        return expect(false, "reference decoder refused a tile of the reference encoder", why);
      }
      env.memory.write(plain.descriptor.base + offset, kTileBytes, decoded);
      codes.push_back(code);
    }
  }
  if (prepare) {
    // every tile is read once from each port of a slice, so each slice holds the translations
    if (!configure(env, prepare(&packed)) || !configure(env, prepare(&plain))) return settle(env, why);
  }
  if (!env.commit(packed.slot, packed.descriptor, true) || !env.commit(plain.slot, plain.descriptor, true)) {
    return settle(env, why);
  }
  // with the pages held by every slice, no sample may need a walk
  uint64_t walk_reads = 0;
  std::vector<std::function<void(const AxiReadRecord&)>> saved;
  if (prepare) {
    read_all(env, packed, 0);
    read_all(env, plain, 1);
    if (!env.drain()) return settle(env, why);
    for (auto& model : env.memories) {
      auto previous = model->on_issue;
      saved.push_back(previous);
      model->on_issue = [previous, &env, &walk_reads](const AxiReadRecord& read) {
        if (previous) previous(read);
        TopEnv::RegionKind kind;
        int context = -1;
        uint64_t address = 0;
        if (env.describe(read.addr, &kind, &context, &address) && kind == TopEnv::kPageTable) walk_reads++;
      };
    }
  }

  std::map<int, uint64_t> latency;
  env.on_answer = [&latency](int, const Pending& pending, const QuadResponse&, uint64_t clock) {
    latency[pending.tag] = clock - pending.accepted;
  };
  int next_tag = 1;
  auto measure = [&](const Surface& surface, uint32_t x, uint32_t y) -> int64_t {
    Quad quad;
    quad.slot = surface.slot;
    quad.lane_valid = 1;
    quad.x[0] = static_cast<uint16_t>(x);
    quad.y[0] = static_cast<uint16_t>(y);
    int tag = next_tag++;
    env.issue(0, quad, tag);
    if (!env.drain()) return -1;
    return latency.count(tag) ? int64_t(latency[tag]) : -1;
  };

  // the descriptors enter the L1 descriptor cache once, away from the measured rows
  measure(plain, 0, 60);
  measure(packed, 0, 60);

  Figures resident;
  Figures missing;
  Figures by_code[16];
  for (int sample = 0; sample < 64 && env.ok(); sample++) {
    bool warm = sample % 2 == 0;
    uint32_t tile = uint32_t(sample / 2) % (tiles_x * (tiles_y - 1));
    uint32_t tx = tile % tiles_x;
    uint32_t ty = tile / tiles_x;
    uint32_t x = tx * 8 + env.below(8);
    uint32_t y = ty * 8 + env.below(8);

    packed.descriptor.version = (packed.descriptor.version + 1) & 0xFF;
    plain.descriptor.version = (plain.descriptor.version + 1) & 0xFF;
    if (!env.commit(packed.slot, packed.descriptor) || !env.commit(plain.slot, plain.descriptor)) break;

    // another tile whose metadata nibble sits in the same 32-byte line
    if (warm) {
      uint64_t line = tile_offset(packed.descriptor, tx, ty) >> 14;
      for (uint32_t other = 0; other < tiles_x * (tiles_y - 1); other++) {
        uint32_t other_x = other % tiles_x;
        uint32_t other_y = other / tiles_x;
        if (other == tile || tile_offset(packed.descriptor, other_x, other_y) >> 14 != line) continue;
        measure(packed, other_x * 8, other_y * 8);
        break;
      }
    }

    int64_t base = measure(plain, x, y);
    int64_t cost = measure(packed, x, y);
    if (base < 0 || cost < 0) break;
    (warm ? resident : missing).extra.push_back(cost - base);
    by_code[codes[tile]].extra.push_back(cost - base);
  }
  env.on_answer = nullptr;
  for (size_t p = 0; p < saved.size(); p++) env.memories[p]->on_issue = saved[p];
  if (!env.ok()) return settle(env, why);

  std::printf("fill cost at a fixed memory latency of %d clocks, compressed miss minus raw miss:\n", kFillLatency);
  std::printf("  metadata resident: %zu misses, mean %+.2f clocks, maximum %+lld clocks\n", resident.extra.size(),
              resident.mean(), static_cast<long long>(resident.maximum()));
  std::printf("  metadata missing:  %zu misses, mean %+.2f clocks, maximum %+lld clocks\n", missing.extra.size(),
              missing.mean(), static_cast<long long>(missing.maximum()));
  for (int code = 0; code < 16; code++) {
    if (by_code[code].extra.empty()) continue;
    std::printf("  code %d: %zu misses, mean %+.2f, maximum %+lld\n", code, by_code[code].extra.size(),
                by_code[code].mean(), static_cast<long long>(by_code[code].maximum()));
  }
  if (prepare) {
    std::printf("%llu walk reads during the samples\n", static_cast<unsigned long long>(walk_reads));
    expect(walk_reads == 0, std::to_string(walk_reads) + " walk reads while every page was translated", why);
  }
  expect(resident.extra.size() == 32 && missing.extra.size() == 32, "fewer than 64 samples measured", why);
  expect(resident.maximum() <= kFillCostTarget,
         "a compressed miss with its metadata resident cost " + std::to_string(resident.maximum()) +
             " clocks more than a raw miss, the target is at most 4",
         why);
  expect(missing.maximum() <= kFillCostTarget,
         "a compressed miss with its metadata missing cost " + std::to_string(missing.maximum()) +
             " clocks more than a raw miss, the target is at most 4",
         why);
  return settle(env, why) && why->empty();
}

}  // namespace top
