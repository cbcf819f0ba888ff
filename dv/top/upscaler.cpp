#include "upscaler.h"

#include <cstdlib>

#include "top_tests.h"

namespace top {

namespace {

// pass one, from the top-left known pixel of the 2x2 around the target
constexpr int kDiagonal[12][2] = {{0, 0},  {1, 0},  {1, 1}, {0, 1}, {-1, 0}, {0, -1},
                                  {1, -1}, {2, 0},  {2, 1}, {1, 2}, {0, 2},  {-1, 1}};

// pass two, around the target on the double-size grid
constexpr int kCross[12][2] = {{0, -1}, {1, 0},  {0, 1}, {-1, 0}, {-1, -2}, {1, -2},
                               {2, -1}, {2, 1},  {1, 2}, {-1, 2}, {-2, 1},  {-2, -1}};

constexpr int kWeightScale = 1 << 12;

}  // namespace

Upscaler::Upscaler(TopEnv& env, std::vector<int> ports, uint32_t width, uint32_t height, uint32_t context,
                   bool compressed)
    : env_(env), ports_(std::move(ports)), compressed_(compressed) {
  if (compressed) {
    source = compressed_surface(env_, 700, width, height, context);
    middle = compressed_surface(env_, 701, 2 * width, 2 * height, context);
  } else {
    source = env_.make_surface(700, 2, width, height, context);
    middle = env_.make_surface(701, 2, 2 * width, 2 * height, context);
  }
  source.descriptor.version = 10;
  middle.descriptor.version = 250;
  source_pixels_.assign(size_t(width) * height, 0);
  middle_pixels_.assign(size_t(4) * width * height, 0);
}

bool Upscaler::configure() {
  return env_.commit(source.slot, source.descriptor, true) && env_.commit(middle.slot, middle.descriptor, true);
}

int Upscaler::mirror(int value, int size) {
  if (value < 0) value = -value;
  if (value >= size) value = 2 * size - 2 - value;
  return value;
}

int Upscaler::luma(const Pixel& pixel) {
  return (2 * pixel.channel[0] + 5 * pixel.channel[1] + pixel.channel[2]) >> 3;
}

std::vector<uint32_t>& Upscaler::pixels_of(const Surface& surface) {
  return surface.slot == source.slot ? source_pixels_ : middle_pixels_;
}

const std::vector<uint32_t>& Upscaler::pixels_of(const Surface& surface) const {
  return surface.slot == source.slot ? source_pixels_ : middle_pixels_;
}

Upscaler::Pixel Upscaler::load(const Surface& surface, int x, int y) const {
  uint32_t value = pixels_of(surface)[mirror(y, surface.height) * surface.width + mirror(x, surface.width)];
  Pixel pixel;
  for (int c = 0; c < 4; c++) pixel.channel[c] = (value >> (8 * c)) & 0xFF;
  return pixel;
}

void Upscaler::store(const Surface& surface, int x, int y, const Pixel& pixel) {
  uint32_t value = 0;
  for (int c = 0; c < 4; c++) value |= uint32_t(pixel.channel[c] & 0xFF) << (8 * c);
  pixels_of(surface)[y * surface.width + x] = value;
}

// the frame goes to memory raw, or tile by tile through the reference encoder
void Upscaler::publish(const Surface& surface) {
  const std::vector<uint32_t>& pixels = pixels_of(surface);
  if (!compressed_) {
    for (uint32_t y = 0; y < surface.height; y++) {
      for (uint32_t x = 0; x < surface.width; x++) write_texel(env_.memory, surface.descriptor, x, y, pixels[y * surface.width + x]);
    }
    return;
  }
  for (uint32_t ty = 0; ty < surface.height / 8; ty++) {
    for (uint32_t tx = 0; tx < surface.width / 8; tx++) {
      uint8_t raw[kTileBytes];
      for (uint32_t row = 0; row < 8; row++) {
        for (uint32_t column = 0; column < 8; column++) {
          uint32_t value = pixels[(8 * ty + row) * surface.width + 8 * tx + column];
          for (uint32_t byte = 0; byte < 4; byte++) raw[tile_byte(row, 4 * column + byte)] = uint8_t(value >> (8 * byte));
        }
      }
      EncodedTile encoded = encode_tile(raw, surface.descriptor.clear, static_cast<uint8_t>(env_.random_word()));
      write_encoded_tile(env_.memory, surface.descriptor, tx, ty, encoded.code, encoded.payload);
      codes[encoded.code & 15]++;
    }
  }
}

void Upscaler::generate_source(int index) {
  for (uint32_t y = 0; y < source.height; y++) {
    for (uint32_t x = 0; x < source.width; x++) {
      bool bright = int(x) * 3 > int(y) * 2 + index * 5;
      Pixel pixel;
      for (int c = 0; c < 4; c++) {
        int ramp = int(x * (c + 3) + y * (5 - c)) + 17 * index;
        pixel.channel[c] = (ramp + (bright ? 120 : 0) + int(env_.below(5))) & 0xFF;
        // a gentler ramp gives coded tiles, and the first tile holds the clear value
        if (compressed_) {
          pixel.channel[c] = ((ramp >> 2) + (bright ? 120 : 0) + int(env_.below(2))) & 0xFF;
          if (x < 8 && y < 8) pixel.channel[c] = (source.descriptor.clear >> (8 * c)) & 0xFF;
        }
      }
      store(source, x, y, pixel);
    }
  }
  publish(source);
}

Upscaler::Pixel Upscaler::diagonal(int i, int j) const {
  Pixel x[12];
  int y[12];
  for (int m = 0; m < 12; m++) {
    x[m] = load(source, i + kDiagonal[m][0], j + kDiagonal[m][1]);
    y[m] = luma(x[m]);
  }
  // edge sensitivities of the four known pixels, paired pixels weighted by one half
  int sense[4] = {
      std::abs(y[0] - y[2]) + (std::abs(y[4] - y[3]) + std::abs(y[5] - y[1])) / 2,
      std::abs(y[1] - y[3]) + (std::abs(y[6] - y[0]) + std::abs(y[7] - y[2])) / 2,
      std::abs(y[0] - y[2]) + (std::abs(y[1] - y[8]) + std::abs(y[3] - y[9])) / 2,
      std::abs(y[1] - y[3]) + (std::abs(y[0] - y[11]) + std::abs(y[2] - y[10])) / 2,
  };
  Pixel result;
  int total = 0;
  int weight[4];
  for (int m = 0; m < 4; m++) {
    weight[m] = kWeightScale / (1 + sense[m]);
    total += weight[m];
  }
  for (int c = 0; c < 4; c++) {
    int sum = 0;
    for (int m = 0; m < 4; m++) sum += weight[m] * x[m].channel[c];
    result.channel[c] = sum / total;
  }
  return result;
}

Upscaler::Pixel Upscaler::cross(int x0, int y0) const {
  Pixel p[12];
  int y[12];
  for (int n = 0; n < 12; n++) {
    p[n] = load(middle, x0 + kCross[n][0], y0 + kCross[n][1]);
    y[n] = luma(p[n]);
  }
  int horizontal = std::abs(y[3] - y[1]) + std::abs(y[11] - y[0]) + std::abs(y[0] - y[6]) +
                   std::abs(y[10] - y[2]) + std::abs(y[2] - y[7]);
  int vertical = std::abs(y[0] - y[2]) + std::abs(y[4] - y[3]) + std::abs(y[3] - y[9]) +
                 std::abs(y[5] - y[1]) + std::abs(y[1] - y[8]);
  int distance[4] = {
      std::abs(y[0] - y[2]) + std::abs(y[4] - y[3]) + std::abs(y[5] - y[1]),
      std::abs(y[3] - y[1]) + std::abs(y[0] - y[6]) + std::abs(y[2] - y[7]),
      std::abs(y[0] - y[2]) + std::abs(y[3] - y[9]) + std::abs(y[1] - y[8]),
      std::abs(y[3] - y[1]) + std::abs(y[11] - y[0]) + std::abs(y[10] - y[2]),
  };
  bool use[4] = {true, true, true, true};
  if (horizontal > vertical) use[1] = use[3] = false;
  if (horizontal < vertical) use[0] = use[2] = false;
  Pixel result;
  for (int c = 0; c < 4; c++) {
    int sum = 0;
    int total = 0;
    for (int n = 0; n < 4; n++) {
      if (!use[n]) continue;
      int weight = kWeightScale / (1 + distance[n]);
      sum += weight * p[n].channel[c];
      total += weight;
    }
    result.channel[c] = sum / total;
  }
  return result;
}

void Upscaler::issue_neighbourhood(const Surface& surface, int x, int y, const int (*offsets)[2], int& next_port) {
  for (int group = 0; group < 3; group++) {
    Quad quad;
    quad.slot = surface.slot;
    quad.lane_valid = 0xF;
    for (int lane = 0; lane < kLanes; lane++) {
      const int* offset = offsets[4 * group + lane];
      quad.x[lane] = static_cast<uint16_t>(mirror(x + offset[0], surface.width));
      quad.y[lane] = static_cast<uint16_t>(mirror(y + offset[1], surface.height));
    }
    env_.issue(ports_[next_port], quad, 1);
    next_port = (next_port + 1) % int(ports_.size());
    quads++;
  }
}

bool Upscaler::wait_answers(const char* what) {
  return env_.run(
      [this] {
        for (int k : ports_) {
          if (env_.port[k].busy()) return false;
        }
        return true;
      },
      2000000, what);
}

bool Upscaler::bump(Surface& surface) {
  surface.descriptor.version = (surface.descriptor.version + 1) & 0xFF;
  return env_.commit(surface.slot, surface.descriptor);
}

bool Upscaler::frame(int index) {
  // a new source frame, under a new version of its slot
  if (!wait_answers("previous frame")) return false;
  generate_source(index);
  if (!bump(source)) return false;

  int next_port = 0;
  for (uint32_t j = 0; j < source.height; j++) {
    for (uint32_t i = 0; i < source.width; i++) issue_neighbourhood(source, i, j, kDiagonal, next_port);
  }
  if (!wait_answers("upscaler pass one")) return false;

  // intermediate surface, then the version bump that publishes it
  Pixel empty = {{0, 0, 0, 0}};
  for (uint32_t y = 0; y < middle.height; y++) {
    for (uint32_t x = 0; x < middle.width; x++) store(middle, x, y, empty);
  }
  for (uint32_t j = 0; j < source.height; j++) {
    for (uint32_t i = 0; i < source.width; i++) {
      store(middle, 2 * i, 2 * j, load(source, i, j));
      store(middle, 2 * i + 1, 2 * j + 1, diagonal(i, j));
    }
  }
  publish(middle);
  if (!bump(middle)) return false;

  for (uint32_t y = 0; y < middle.height; y++) {
    for (uint32_t x = (y + 1) & 1; x < middle.width; x += 2) issue_neighbourhood(middle, x, y, kCross, next_port);
  }
  if (!wait_answers("upscaler pass two")) return false;

  for (uint32_t y = 0; y < middle.height; y++) {
    for (uint32_t x = (y + 1) & 1; x < middle.width; x += 2) {
      Pixel pixel = cross(x, y);
      for (int c = 0; c < 4; c++) checksum = checksum * 31 + uint64_t(pixel.channel[c]);
    }
  }
  return env_.ok();
}

}  // namespace top
