// ============================================================================
// tb_ports.h
// Field access on packed per-slice ports
// ============================================================================
#pragma once

#include <cstdint>
#include <type_traits>

inline uint64_t field_mask(int width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T>
inline uint64_t get_field(const T& port, int lsb, int width) {
  if constexpr (std::is_integral<T>::value) {
    return (static_cast<uint64_t>(port) >> lsb) & field_mask(width);
  } else {
    uint64_t result = 0;
    int      taken  = 0;
    while (taken < width) {
      int      bit    = lsb + taken;
      int      offset = bit % 32;
      int      count  = 32 - offset < width - taken ? 32 - offset : width - taken;
      uint64_t chunk  = (static_cast<uint64_t>(port[bit / 32]) >> offset) & field_mask(count);
      result |= chunk << taken;
      taken += count;
    }
    return result;
  }
}

template <typename T>
inline void set_field(T& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = field_mask(width) << lsb;
    uint64_t next = (static_cast<uint64_t>(port) & ~mask) | ((value << lsb) & mask);
    port          = static_cast<T>(next);
  } else {
    int taken = 0;
    while (taken < width) {
      int      bit    = lsb + taken;
      int      offset = bit % 32;
      int      count  = 32 - offset < width - taken ? 32 - offset : width - taken;
      uint32_t mask   = static_cast<uint32_t>(field_mask(count) << offset);
      uint32_t chunk  = static_cast<uint32_t>(((value >> taken) & field_mask(count)) << offset);
      port[bit / 32]  = (port[bit / 32] & ~mask) | chunk;
      taken += count;
    }
  }
}

// Slice k of a port whose per-slice width is W
#define PORT_GET(port, slice, width) get_field(top->port, (slice) * (width), (width))
#define PORT_SET(port, slice, width, value) set_field(top->port, (slice) * (width), (width), (value))
