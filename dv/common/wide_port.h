#pragma once

#include <cstdint>
#include <type_traits>

// Verilator ports up to 64 bits are integers, wider ones are arrays of 32-bit words
namespace wide_port {

template <typename Port>
uint64_t field(const Port& port, int lsb, int width) {
  if constexpr (std::is_integral<Port>::value) {
    uint64_t value = static_cast<uint64_t>(port) >> lsb;
    return width >= 64 ? value : value & ((uint64_t(1) << width) - 1);
  } else {
    uint64_t value = 0;
    for (int bit = 0; bit < width;) {
      int position = lsb + bit;
      int take = 32 - position % 32;
      if (take > width - bit) take = width - bit;
      uint64_t chunk = (uint64_t(port[position / 32]) >> (position % 32)) & ((uint64_t(1) << take) - 1);
      value |= chunk << bit;
      bit += take;
    }
    return value;
  }
}

template <typename Port>
void set_field(Port& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral<Port>::value) {
    uint64_t mask = (width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1) << lsb;
    uint64_t current = static_cast<uint64_t>(port);
    port = static_cast<Port>((current & ~mask) | ((value << lsb) & mask));
  } else {
    for (int bit = 0; bit < width;) {
      int position = lsb + bit;
      int take = 32 - position % 32;
      if (take > width - bit) take = width - bit;
      uint32_t mask = static_cast<uint32_t>(((uint64_t(1) << take) - 1) << (position % 32));
      uint32_t chunk = static_cast<uint32_t>(((value >> bit) << (position % 32)) & mask);
      port[position / 32] = (port[position / 32] & ~mask) | chunk;
      bit += take;
    }
  }
}

}  // namespace wide_port

// fields of any width, value held as 32-bit words
template <typename Port>
void put_bits(Port& port, int lsb, int width, const uint32_t* value) {
  for (int bit = 0; bit < width; bit += 32) {
    int take = width - bit < 32 ? width - bit : 32;
    wide_port::set_field(port, lsb + bit, take, value[bit / 32]);
  }
}

template <typename Port>
void get_bits(const Port& port, int lsb, int width, uint32_t* value) {
  for (int bit = 0; bit < width; bit += 32) {
    int take = width - bit < 32 ? width - bit : 32;
    value[bit / 32] = static_cast<uint32_t>(wide_port::field(port, lsb + bit, take));
  }
}
