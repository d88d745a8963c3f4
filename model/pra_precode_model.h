#pragma once

#include <array>
#include <complex>
#include <vector>

#include "pra_group_model.h"
#include "pra_types.h"

namespace pra {

using Symbols = std::vector<std::array<Cplx16, kMaxLayers>>;  // [re][layer], s0.15
using OutputRe = std::array<Cplx16, kMaxRx>;                  // s0.15 by antenna

struct PrecodeResult {
  bool loaded = false;
  Context ctx;  // factor of the group pipeline, unpivoted
  std::array<std::array<CplxFx, kMaxLayers>, kMaxRx> w{};  // [antenna][layer], raw
  int w_frac = 0;
  std::vector<OutputRe> out;
};

// x holds the complete REs only; a group without one produces nothing
PrecodeResult precode_model(const Job& job, const ChannelCols& h, const Symbols& x);

// DOUBLE-PRECISION REFERENCE
using CplxD = std::complex<double>;

struct PrecodeReference {
  std::vector<std::vector<CplxD>> w;    // [antenna][layer]
  std::vector<std::vector<CplxD>> out;  // [re][antenna], sample units
};

PrecodeReference precode_reference(const Job& job, const ChannelCols& h, const Symbols& x);

}  // namespace pra
