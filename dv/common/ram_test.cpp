#include <string>
#include <vector>

#include "harness.h"

struct Shape {
  int width;
  int depth;
};

#ifdef RAM_1R1W
static const Shape kShapes[] = {{800, 128}, {64, 128}, {100, 96}, {64, 256}, {70, 192}, {16, 64}};
static const int kAddrMax = 8;
static const int kWidthMax = 800;
#else
static const Shape kShapes[] = {{512, 64},  {256, 256}, {100, 768},  {64, 128},
                                {512, 512}, {48, 64},   {128, 1024}, {200, 192}};
static const int kAddrMax = 10;
static const int kWidthMax = 512;
#endif
static const int kConfigs = sizeof(kShapes) / sizeof(kShapes[0]);
static const int kWords = (kWidthMax + 31) / 32;
static const uint64_t kCycles = 40000;

typedef std::vector<uint32_t> Word;

struct Reference {
  Shape shape;
  std::vector<Word> memory;
  std::vector<bool> written;
  Word rdata;
  bool rdata_known = false;

  explicit Reference(const Shape& s)
      : shape(s), memory(s.depth, Word(kWords, 0)), written(s.depth, false), rdata(kWords, 0) {}
};

static Word random_word(Bench& bench, int width) {
  Word value(kWords, 0);
  for (int i = 0; i < (width + 31) / 32; i++) value[i] = bench.word();
  if (width % 32) value[(width - 1) / 32] &= (1u << (width % 32)) - 1;
  return value;
}

static uint32_t pick_address(Bench& bench, const Shape& shape, double hot_rate) {
  // a small hot window makes read-after-write pairs common
  if (bench.chance(hot_rate)) return bench.below(4);
  return bench.below(shape.depth);
}

struct Scenario {
  const char* name;
  double access_rate;
  double write_rate;
  double hot_rate;
  double collide_rate;
};

static bool run(Bench& bench, const Scenario& scenario, std::string& error) {
  Vdut* dut = bench.dut();
  std::vector<Reference> models;
  for (int i = 0; i < kConfigs; i++) models.emplace_back(kShapes[i]);

  for (uint64_t step = 0; step < kCycles; step++) {
    struct Op {
      bool write;
      uint32_t write_address;
      Word data;
      bool read;
      uint32_t read_address;
    };
    std::vector<Op> ops(kConfigs);

    for (int i = 0; i < kConfigs; i++) {
      const Shape& shape = kShapes[i];
      Op& op = ops[i];
#ifdef RAM_1R1W
      op.write = bench.chance(scenario.access_rate * scenario.write_rate);
      op.read = bench.chance(scenario.access_rate);
      op.write_address = pick_address(bench, shape, scenario.hot_rate);
      op.read_address = bench.chance(scenario.collide_rate) ? op.write_address
                                                             : pick_address(bench, shape, scenario.hot_rate);
#else
      bool enable = bench.chance(scenario.access_rate);
      op.write = enable && bench.chance(scenario.write_rate);
      op.read = enable && !op.write;
      op.write_address = pick_address(bench, shape, scenario.hot_rate);
      op.read_address = op.write_address;
#endif
      op.data = random_word(bench, shape.width);

      uint32_t write_address[1] = {op.write_address};
      uint32_t read_address[1] = {op.read_address};
      uint32_t one[1] = {1};
      uint32_t zero[1] = {0};
#ifdef RAM_1R1W
      put_bits(dut->we, i, 1, op.write ? one : zero);
      put_bits(dut->re, i, 1, op.read ? one : zero);
      put_bits(dut->waddr, i * kAddrMax, kAddrMax, write_address);
      put_bits(dut->raddr, i * kAddrMax, kAddrMax, read_address);
      (void)zero;
#else
      put_bits(dut->en, i, 1, (op.write || op.read) ? one : zero);
      put_bits(dut->we, i, 1, op.write ? one : zero);
      put_bits(dut->addr, i * kAddrMax, kAddrMax, op.write ? write_address : read_address);
#endif
      put_bits(dut->wdata, i * kWidthMax, kWidthMax, op.data.data());
    }
    bench.settle();

    if (!bench.tick()) {
      error = "cycle " + std::to_string(bench.cycle()) + ": assertion failed";
      return false;
    }

    for (int i = 0; i < kConfigs; i++) {
      Reference& model = models[i];
      const Op& op = ops[i];

      // the read sees memory as it was before this clock's write
      if (op.read) {
        model.rdata_known = model.written[op.read_address];
        model.rdata = model.memory[op.read_address];
      }
      if (op.write) {
        model.memory[op.write_address] = op.data;
        model.written[op.write_address] = true;
      }

      if (model.rdata_known) {
        Word seen(kWords, 0);
        get_bits(dut->rdata, i * kWidthMax, kWidthMax, seen.data());
        if (seen != model.rdata) {
          error = "cycle " + std::to_string(bench.cycle()) + ": instance " + std::to_string(i) +
                  " (" + std::to_string(model.shape.width) + "x" + std::to_string(model.shape.depth) +
                  ") rdata mismatch";
          return false;
        }
      }
    }
  }
  return true;
}

int main(int argc, char** argv) {
  const Scenario scenarios[] = {
      {"mixed", 0.7, 0.5, 0.2, 0.2},
      {"write heavy", 0.9, 0.8, 0.1, 0.3},
      {"read heavy", 0.9, 0.1, 0.3, 0.3},
      {"idle gaps", 0.2, 0.5, 0.5, 0.5},
  };

  return run_scenarios(argc, argv, scenarios, 21, run);
}
