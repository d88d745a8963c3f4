#pragma once

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "../../../model/pra_group_model.h"
#include "../../../model/pra_qam.h"
#include "../../wide_bits.h"

namespace tb {

using Cd = std::complex<double>;
using Matrix = std::vector<std::vector<Cd>>;  // [row][col]

// STIMULUS
struct Random {
  explicit Random(uint64_t seed) : engine(seed) {}
  std::mt19937_64 engine;
  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(engine); }
  double uniform(double low, double high) { return std::uniform_real_distribution<double>(low, high)(engine); }
  bool chance(double p) { return uniform(0.0, 1.0) < p; }
  Cd gauss() {
    std::normal_distribution<double> normal(0.0, std::sqrt(0.5));
    return {normal(engine), normal(engine)};
  }
};

// Orthonormal columns by Gram-Schmidt
inline Matrix orthonormal(Random& rng, int rows, int cols) {
  Matrix q(rows, std::vector<Cd>(cols));
  for (int c = 0; c < cols; ++c) {
    std::vector<Cd> v(rows);
    for (auto& x : v) x = rng.gauss();
    for (int pass = 0; pass < 2; ++pass) {
      for (int k = 0; k < c; ++k) {
        Cd dot = 0.0;
        for (int r = 0; r < rows; ++r) dot += std::conj(q[r][k]) * v[r];
        for (int r = 0; r < rows; ++r) v[r] -= dot * q[r][k];
      }
    }
    double norm = 0.0;
    for (auto& x : v) norm += std::norm(x);
    norm = std::sqrt(norm);
    for (int r = 0; r < rows; ++r) q[r][c] = v[r] / norm;
  }
  return q;
}

inline int16_t to_raw(double value) {
  return static_cast<int16_t>(std::clamp(std::lround(value * 32768.0), -32768L, 32767L));
}

inline Matrix to_matrix(const pra::ChannelCols& cols, int n_rx) {
  Matrix h(n_rx, std::vector<Cd>(cols.size()));
  for (size_t c = 0; c < cols.size(); ++c) {
    for (int a = 0; a < n_rx; ++a) h[a][c] = Cd(cols[c][a].re, cols[c][a].im) / 32768.0;
  }
  return h;
}

inline pra::ChannelCols to_cols(const Matrix& h) {
  const int rows = static_cast<int>(h.size());
  const int cols = static_cast<int>(h[0].size());
  double peak = 1e-30;
  for (const auto& row : h) {
    for (const auto& x : row) peak = std::max({peak, std::abs(x.real()), std::abs(x.imag())});
  }
  pra::ChannelCols out(cols, std::vector<pra::Cplx16>(rows));
  for (int c = 0; c < cols; ++c) {
    for (int a = 0; a < rows; ++a) out[c][a] = {to_raw(h[a][c].real()), to_raw(h[a][c].imag())};
  }
  return out;
}

// H = U S V^H, singular values log-spaced from 1 down to 1/cond, scaled to peak
inline Matrix channel(Random& rng, int n_rx, int n_layers, double cond, double peak) {
  Matrix u = orthonormal(rng, n_rx, n_layers);
  Matrix v = orthonormal(rng, n_layers, n_layers);
  Matrix h(n_rx, std::vector<Cd>(n_layers));
  for (int a = 0; a < n_rx; ++a) {
    for (int c = 0; c < n_layers; ++c) {
      Cd sum = 0.0;
      for (int k = 0; k < n_layers; ++k) {
        const double s = n_layers > 1 ? std::pow(cond, -static_cast<double>(k) / (n_layers - 1)) : 1.0;
        sum += u[a][k] * s * std::conj(v[c][k]);
      }
      h[a][c] = sum;
    }
  }
  double top = 1e-30;
  for (const auto& row : h) {
    for (const auto& x : row) top = std::max({top, std::abs(x.real()), std::abs(x.imag())});
  }
  for (auto& row : h) {
    for (auto& x : row) x *= peak / top;
  }
  return h;
}

// Random QAM symbols through H plus noise of variance n0, clipped into s0.15
inline pra::Samples samples(Random& rng, const pra::Job& job, const Matrix& h, int count, double n0) {
  pra::Samples y(count, std::vector<pra::Cplx16>(job.n_rx));
  for (int re = 0; re < count; ++re) {
    std::vector<Cd> value(job.n_rx);
    for (int c = 0; c < job.n_layers; ++c) {
      const pra::Qam qam = job.qam[c];
      const pra::Point point = pra::qam_map(qam, rng.range(0, pra::qam_points(qam) - 1));
      const Cd symbol = Cd(point.i, point.q) * pra::qam_scale(qam);
      for (int a = 0; a < job.n_rx; ++a) value[a] += h[a][c] * symbol;
    }
    for (int a = 0; a < job.n_rx; ++a) {
      value[a] += rng.gauss() * std::sqrt(n0);
      y[re][a] = {to_raw(value[a].real()), to_raw(value[a].imag())};
    }
  }
  return y;
}

inline uint32_t n0_raw(double n0) {
  return static_cast<uint32_t>(std::clamp(std::llround(n0 * 4294967296.0), 0LL, 4294967295LL));
}

// DOUBLE-PRECISION FACTOR
// L' with P^T G P = L'^H L' and M = L'^-1, from G and a given order
struct DoubleFactor {
  Matrix l;
  Matrix m;
};

inline DoubleFactor factor_double(const Matrix& g, const std::vector<int>& perm) {
  const int n = static_cast<int>(g.size());
  Matrix b(n, std::vector<Cd>(n)), l(n, std::vector<Cd>(n)), m(n, std::vector<Cd>(n));
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j < n; ++j) b[i][j] = g[perm[i]][perm[j]];
  }
  for (int col = n - 1; col >= 0; --col) {
    double diag = b[col][col].real();
    for (int k = col + 1; k < n; ++k) diag -= std::norm(l[k][col]);
    l[col][col] = std::sqrt(std::max(diag, 1e-300));
    for (int row = col - 1; row >= 0; --row) {
      Cd sum = b[row][col];
      for (int k = col + 1; k < n; ++k) sum -= std::conj(l[k][row]) * l[k][col];
      l[col][row] = std::conj(sum / l[col][col]);
    }
  }
  for (int col = 0; col < n; ++col) {
    m[col][col] = 1.0 / l[col][col];
    for (int row = col + 1; row < n; ++row) {
      Cd sum = 0.0;
      for (int k = col; k < row; ++k) sum += l[row][k] * m[k][col];
      m[row][col] = -sum / l[row][row];
    }
  }
  return {l, m};
}

inline double rel_error(const Matrix& seen, const Matrix& expected) {
  double err = 0.0, norm = 0.0;
  for (size_t i = 0; i < expected.size(); ++i) {
    for (size_t j = 0; j < expected[i].size(); ++j) {
      err += std::norm(seen[i][j] - expected[i][j]);
      norm += std::norm(expected[i][j]);
    }
  }
  return norm > 0 ? std::sqrt(err / norm) : std::sqrt(err);
}

}  // namespace tb
