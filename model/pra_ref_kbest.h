#pragma once

#include <complex>
#include <cstdint>
#include <vector>

#include "pra_types.h"

namespace pra {

using Complex = std::complex<double>;

struct RefResult {
  std::vector<uint8_t> hard_bits;  // original layer order, bits b0 upward
  std::vector<double> llr;         // gain * (G1 - G0) / N0, unsaturated
  std::vector<int> perm;           // depth -> original layer
  int retries = 0;
  int fallbacks = 0;
};

// h is [layer][antenna] and y is [antenna]. K, alpha, fill and MMSE loading come from the job.
RefResult ref_kbest(const Job& job, const std::vector<std::vector<Complex>>& h, const std::vector<Complex>& y,
                    double n0);

}  // namespace pra
