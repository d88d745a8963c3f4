#pragma once

#include <array>
#include <vector>

#include "pra_types.h"

namespace pra {

using ChannelCols = std::vector<std::vector<Cplx16>>;  // [layer][antenna]
using Samples = std::vector<std::vector<Cplx16>>;      // [re][antenna]
using Square = std::array<std::array<CplxFx, kMaxLayers>, kMaxLayers>;

// pra_gram_t: G = 2^exp (H^H H + N0 I), s1.30, upper triangle valid
struct GramResult {
  Job job;
  int exp = 0;
  Square g{};
};

// Whitening matrix A by depth and antenna, and the whitened REs
struct WhitenResult {
  std::array<std::array<CplxFx, kMaxRx>, kMaxLayers> a{};
  int a_frac = 0;
  std::vector<Vector> vectors;
};

struct GroupResult {
  bool loaded = false;
  Context ctx;
  std::vector<Vector> vectors;
  int re_count = 0;
};

// Reciprocal square root of the factorization, 1/sqrt(x 2^-30) = y 2^-30 2^(14 - a)
struct Rsqrt {
  int64_t y = 0;
  int a = 0;
};

Rsqrt rsqrt(int64_t x);

GramResult gram_model(const Job& job, const ChannelCols& h);
Context chol_model(const GramResult& gram);
WhitenResult whiten_model(const Context& ctx, const ChannelCols& h, const Samples& y);

// y holds the complete REs only; a group without one loads nothing
GroupResult group_model(const Job& job, const ChannelCols& h, const Samples& y);

}  // namespace pra

// Flat entry point for the Python checks (ctypes)
extern "C" int pra_group_model_flat(const int64_t* job_fields, const int16_t* h, const int16_t* y,
                                    int re_count, int64_t* out);
