#include "pra_precode_model.h"

#include <algorithm>
#include <cmath>

#include "pra_detect_model.h"
#include "pra_fixed.h"
#include "pra_linalg.h"

namespace pra {

// BIT-EXACT MODEL
namespace {

constexpr int kBW = 18;  // s1.16
constexpr int kVW = 18;  // s8.9
constexpr int kMW = 32;  // s8.23
constexpr int kWW = 18;  // s2.15
constexpr int kWFrac = 15;
constexpr int kOutW = 16;
constexpr int64_t kRsqrtMax = (int64_t{1} << 48) - 1;

// Symmetric clamp, so that a negation cannot overflow
int64_t ssat(i128 value, int width) {
  const int64_t limit = max_signed(width);
  if (value > limit) return limit;
  if (value < -limit) return -limit;
  return static_cast<int64_t>(value);
}

CplxWide wide(const Cplx16& value) { return {value.re, value.im}; }

// conj(B) M', one row of M' held by layer
CplxWide conj_b_times_row(const std::array<CplxFx, kMaxLayers>& b, const std::array<CplxFx, kMaxLayers>& row,
                          int k) {
  CplxWide acc;
  for (int l = 0; l <= k; ++l) acc = cadd(acc, cmul_conj(to_wide(b[l]), to_wide(row[l])));
  return acc;
}

}  // namespace

PrecodeResult precode_model(const Job& job, const ChannelCols& h, const Symbols& x) {
  PrecodeResult result;
  if (x.empty()) return result;
  result.loaded = true;
  result.w_frac = kWFrac;

  // A downlink group is always loaded with N0 and never pivoted
  Job loaded = job;
  loaded.downlink = true;
  loaded.mmse = true;
  result.ctx = chol_model(gram_model(loaded, h));
  result.ctx.job = job;

  const int n = job.n_layers;
  const int n_rx = job.n_rx;
  const int e = result.ctx.exp;
  const auto& m = result.ctx.m;

  // B = H_s M, s1.16
  std::array<std::array<CplxFx, kMaxLayers>, kMaxRx> b{};
  for (int ant = 0; ant < n_rx; ++ant) {
    for (int k = 0; k < n; ++k) {
      CplxWide acc;
      for (int j = k; j < n; ++j) acc = cadd(acc, cmul(wide(h[j][ant]), to_wide(m[j][k])));
      b[ant][k] = {ssat(round_shift(acc.re, 22 - e / 2), kBW), ssat(round_shift(acc.im, 22 - e / 2), kBW)};
    }
  }

  // ||W_s||_F^2 from conj(B M^H) at s8.9
  i128 norm2 = 0;
  for (int ant = 0; ant < n_rx; ++ant) {
    for (int k = 0; k < n; ++k) {
      const CplxFx v = round_sat(conj_b_times_row(b[ant], m[k], k), 30, kVW);
      norm2 += i128{v.re} * v.re + i128{v.im} * v.im;
    }
  }

  // 1/sqrt(N2 / n) scales M
  i128 mean = round_shift(norm2 * seg_recip(n), 4);
  mean = std::clamp<i128>(mean, 1, kRsqrtMax);
  const Rsqrt root = rsqrt(static_cast<int64_t>(mean));
  std::array<std::array<CplxFx, kMaxLayers>, kMaxLayers> scaled{};
  for (int k = 0; k < n; ++k) {
    for (int j = 0; j <= k; ++j) {
      scaled[k][j] = {sat_signed(round_shift(i128{m[k][j].re} * root.y, 16 + root.a), kMW),
                      sat_signed(round_shift(i128{m[k][j].im} * root.y, 16 + root.a), kMW)};
    }
  }

  // Conjugated weights, s2.15
  for (int ant = 0; ant < n_rx; ++ant) {
    for (int k = 0; k < n; ++k) result.w[ant][k] = round_sat(conj_b_times_row(b[ant], scaled[k], k), 24, kWW);
  }

  // Outputs, lanes at or above n_rx stay zero
  for (const auto& symbols : x) {
    OutputRe out{};
    for (int ant = 0; ant < n_rx; ++ant) {
      CplxWide acc;
      for (int k = 0; k < n; ++k) acc = cadd(acc, cmul(to_wide(result.w[ant][k]), wide(symbols[k])));
      const CplxFx sample = round_sat(acc, 15, kOutW);
      out[ant] = {static_cast<int16_t>(sample.re), static_cast<int16_t>(sample.im)};
    }
    result.out.push_back(out);
  }
  return result;
}

// REFERENCE
namespace {

using MatrixD = std::vector<std::vector<CplxD>>;

CplxD sample(const Cplx16& value) { return CplxD(value.re, value.im) / 32768.0; }

}  // namespace

PrecodeReference precode_reference(const Job& job, const ChannelCols& h, const Symbols& x) {
  PrecodeReference reference;
  const int n = job.n_layers;
  const int n_rx = job.n_rx;
  const double n0 = static_cast<double>(job.n0) / 4294967296.0;

  // G = H^H H + N0 I; D cancels in H D G^-1 D
  MatrixD g(n, std::vector<CplxD>(n));
  for (int row = 0; row < n; ++row) {
    for (int col = 0; col < n; ++col) {
      CplxD sum = 0.0;
      for (int ant = 0; ant < n_rx; ++ant) sum += std::conj(sample(h[row][ant])) * sample(h[col][ant]);
      g[row][col] = sum + (row == col ? n0 : 0.0);
    }
  }
  const MatrixD g_inv = inverse(g);

  // W = conj(H G^-1), then ||W||_F^2 = n
  reference.w.assign(n_rx, std::vector<CplxD>(n));
  double norm = 0.0;
  for (int ant = 0; ant < n_rx; ++ant) {
    for (int layer = 0; layer < n; ++layer) {
      CplxD sum = 0.0;
      for (int k = 0; k < n; ++k) sum += sample(h[k][ant]) * g_inv[k][layer];
      reference.w[ant][layer] = std::conj(sum);
      norm += std::norm(sum);
    }
  }
  const double power = std::sqrt(n / norm);
  for (auto& row : reference.w) {
    for (auto& value : row) value *= power;
  }

  for (const auto& symbols : x) {
    std::vector<CplxD> out(n_rx);
    for (int ant = 0; ant < n_rx; ++ant) {
      for (int layer = 0; layer < n; ++layer) out[ant] += reference.w[ant][layer] * sample(symbols[layer]);
    }
    reference.out.push_back(std::move(out));
  }
  return reference;
}

}  // namespace pra
