#pragma once

#include <cstdint>

#include "pra_types.h"

namespace pra {

using i128 = __int128;

inline int64_t min_signed(int width) { return -(int64_t{1} << (width - 1)); }
inline int64_t max_signed(int width) { return (int64_t{1} << (width - 1)) - 1; }
inline int64_t max_unsigned(int width) { return (int64_t{1} << width) - 1; }

inline int64_t sat_signed(i128 value, int width) {
  if (value > max_signed(width)) return max_signed(width);
  if (value < min_signed(width)) return min_signed(width);
  return static_cast<int64_t>(value);
}

inline int64_t sat_unsigned(i128 value, int width) {
  if (value < 0) return 0;
  if (value > max_unsigned(width)) return max_unsigned(width);
  return static_cast<int64_t>(value);
}

// Half-up rounding
inline i128 round_shift(i128 value, int shift) {
  if (shift <= 0) return value * (i128{1} << -shift);
  return (value + (i128{1} << (shift - 1))) >> shift;
}

// Truncation toward minus infinity
inline i128 floor_shift(i128 value, int shift) {
  if (shift <= 0) return value * (i128{1} << -shift);
  return value >> shift;
}

inline int64_t round_sat(i128 value, int shift, int width) {
  return sat_signed(round_shift(value, shift), width);
}

inline int64_t round_sat_unsigned(i128 value, int shift, int width) {
  return sat_unsigned(round_shift(value, shift), width);
}

// COMPLEX RAW VALUES
struct CplxWide {
  i128 re = 0;
  i128 im = 0;
};

inline CplxWide to_wide(const CplxFx& value) { return {value.re, value.im}; }

inline CplxWide cmul(const CplxWide& a, const CplxWide& b) {
  return {a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}

// conj(a) * b
inline CplxWide cmul_conj(const CplxWide& a, const CplxWide& b) {
  return {a.re * b.re + a.im * b.im, a.re * b.im - a.im * b.re};
}

inline CplxWide cadd(const CplxWide& a, const CplxWide& b) { return {a.re + b.re, a.im + b.im}; }
inline CplxWide csub(const CplxWide& a, const CplxWide& b) { return {a.re - b.re, a.im - b.im}; }

inline CplxFx round_sat(const CplxWide& value, int shift, int width) {
  return {round_sat(value.re, shift, width), round_sat(value.im, shift, width)};
}

inline double to_double(int64_t raw, int frac) { return static_cast<double>(raw) / static_cast<double>(int64_t{1} << frac); }

}  // namespace pra
