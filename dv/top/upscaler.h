#pragma once

#include <cstdint>
#include <vector>

#include "top_env.h"

namespace top {

// Texture client that replays the access pattern of a two-pass edge-directed upscaler.
// Pass one reads 12-pixel neighbourhoods of the source frame and writes the diagonal
// pixels of a double-size intermediate surface. The driver then bumps the intermediate
// slot's version, and pass two reads 12-pixel neighbourhoods of the intermediate surface
// back through the cache. Borders are mirrored.
class Upscaler {
 public:
  Upscaler(TopEnv& env, std::vector<int> ports, uint32_t width, uint32_t height, uint32_t context,
           bool compressed = false);

  Surface source;
  Surface middle;
  uint64_t checksum = 0;
  uint64_t quads = 0;
  // tiles written per metadata code, on compressed surfaces
  uint64_t codes[16] = {};

  bool configure();
  bool frame(int index);

 private:
  struct Pixel {
    int channel[4];
  };

  void generate_source(int index);
  Pixel load(const Surface& surface, int x, int y) const;
  void store(const Surface& surface, int x, int y, const Pixel& pixel);
  void publish(const Surface& surface);
  std::vector<uint32_t>& pixels_of(const Surface& surface);
  const std::vector<uint32_t>& pixels_of(const Surface& surface) const;
  void issue_neighbourhood(const Surface& surface, int x, int y, const int (*offsets)[2], int& next_port);
  bool wait_answers(const char* what);
  bool bump(Surface& surface);
  static int mirror(int value, int size);
  static int luma(const Pixel& pixel);
  Pixel diagonal(int i, int j) const;
  Pixel cross(int x, int y) const;

  TopEnv& env_;
  std::vector<int> ports_;
  bool compressed_;
  std::vector<uint32_t> source_pixels_;
  std::vector<uint32_t> middle_pixels_;
};

}  // namespace top
