// ============================================================================
// sit_model_fixed.h : fixed-point helpers of the reference model
// ============================================================================

#ifndef SIT_MODEL_FIXED_H
#define SIT_MODEL_FIXED_H

#include <cstdint>

namespace sit {

using i128 = __int128;

constexpr uint64_t PED_MAX = (1ull << 40) - 1;

// Round to nearest, ties away from zero, dropping s fraction bits
inline i128 rnd(i128 x, int s) {
  if (s <= 0) return x;
  i128 half = static_cast<i128>(1) << (s - 1);
  i128 mag  = x < 0 ? -x : x;
  i128 q    = (mag + half) >> s;
  return x < 0 ? -q : q;
}

// Clamp to a W-bit two's complement range
inline int64_t sat_signed(i128 x, int w) {
  i128 hi = (static_cast<i128>(1) << (w - 1)) - 1;
  i128 lo = -(static_cast<i128>(1) << (w - 1));
  if (x > hi) return static_cast<int64_t>(hi);
  if (x < lo) return static_cast<int64_t>(lo);
  return static_cast<int64_t>(x);
}

// Clamp to a W-bit unsigned range
inline uint64_t sat_unsigned(i128 x, int w) {
  i128 hi = (static_cast<i128>(1) << w) - 1;
  if (x > hi) return static_cast<uint64_t>(hi);
  if (x < 0) return 0;
  return static_cast<uint64_t>(x);
}

// Floor division by 2^s (arithmetic shift)
inline int64_t floor_shift(int64_t x, int s) { return x >> s; }

// Sign-extend the low w bits
inline int64_t sext(uint64_t x, int w) {
  uint64_t m = 1ull << (w - 1);
  x &= (w == 64) ? ~0ull : ((1ull << w) - 1);
  return static_cast<int64_t>((x ^ m) - m);
}

// Field access in a little-endian word array
inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    value |= static_cast<uint64_t>((words[pos >> 5] >> (pos & 31)) & 1u) << bit;
  }
  return value;
}

inline void set_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos & 31);
    if ((value >> bit) & 1u) {
      words[pos >> 5] |= mask;
    } else {
      words[pos >> 5] &= ~mask;
    }
  }
}

// Modular time compare: a before b
inline bool before(uint32_t a, uint32_t b) {
  return static_cast<int32_t>(a - b) < 0;
}

}  // namespace sit

#endif
