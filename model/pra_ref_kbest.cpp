#include "pra_ref_kbest.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <limits>

#include "pra_linalg.h"
#include "pra_qam.h"

namespace pra {

namespace {

using Matrix = std::vector<std::vector<Complex>>;

// Lower C with a = C C^H
Matrix cholesky(const Matrix& a) {
  const int n = static_cast<int>(a.size());
  Matrix c(n, std::vector<Complex>(n));
  for (int j = 0; j < n; ++j) {
    double diag = a[j][j].real();
    for (int k = 0; k < j; ++k) diag -= std::norm(c[j][k]);
    const double root = std::sqrt(std::max(diag, 1e-300));
    c[j][j] = root;
    for (int i = j + 1; i < n; ++i) {
      Complex sum = a[i][j];
      for (int k = 0; k < j; ++k) sum -= c[i][k] * std::conj(c[j][k]);
      c[i][j] = sum / root;
    }
  }
  return c;
}

struct Node {
  double metric = 0.0;
  std::array<Point, kMaxLayers> x{};
};

}  // namespace

RefResult ref_kbest(const Job& job, const std::vector<std::vector<Complex>>& h, const std::vector<Complex>& y,
                    double n0) {
  RefResult result;
  const int n = job.n_layers;
  const int n_rx = job.n_rx;

  // Gram matrix
  Matrix g(n, std::vector<Complex>(n));
  for (int row = 0; row < n; ++row) {
    for (int col = 0; col < n; ++col) {
      Complex sum = 0.0;
      for (int ant = 0; ant < n_rx; ++ant) sum += std::conj(h[row][ant]) * h[col][ant];
      g[row][col] = sum;
    }
    if (job.mmse) g[row][row] += n0;
  }

  // V-BLAST order from the weighted pivoted factor of G^-1
  Matrix schur = inverse(g);
  std::vector<int> perm;
  std::vector<bool> taken(n, false);
  for (int t = 0; t < n; ++t) {
    int pick = -1;
    double pick_value = 0.0;
    for (int j = 0; j < n; ++j) {
      if (taken[j]) continue;
      const double c = qam_scale(job.qam[j]);
      const double value = schur[j][j].real() / (c * c);
      if (pick < 0 || value < pick_value) {
        pick = j;
        pick_value = value;
      }
    }
    taken[pick] = true;
    perm.push_back(pick);
    const Complex pivot = schur[pick][pick];
    Matrix next = schur;
    for (int a = 0; a < n; ++a) {
      for (int b = 0; b < n; ++b) next[a][b] -= schur[a][pick] * schur[pick][b] / pivot;
    }
    schur = next;
  }
  result.perm = perm;

  // L' and M = L'^-1 of the permuted G
  Matrix g_perm(n, std::vector<Complex>(n));
  for (int a = 0; a < n; ++a) {
    for (int b = 0; b < n; ++b) g_perm[a][b] = g[perm[a]][perm[b]];
  }
  const Matrix m = cholesky(inverse(g_perm));
  const Matrix l_prime = inverse(m);

  // z = M^H P^T H^H y and L = L' D_p
  std::vector<Complex> hy(n);
  for (int a = 0; a < n; ++a) {
    Complex sum = 0.0;
    for (int ant = 0; ant < n_rx; ++ant) sum += std::conj(h[perm[a]][ant]) * y[ant];
    hy[a] = sum;
  }
  std::vector<Complex> z(n);
  for (int t = 0; t < n; ++t) {
    Complex sum = 0.0;
    for (int a = 0; a < n; ++a) sum += std::conj(m[a][t]) * hy[a];
    z[t] = sum;
  }
  Matrix l(n, std::vector<Complex>(n));
  std::vector<Qam> qam(n);
  for (int t = 0; t < n; ++t) {
    qam[t] = job.qam[perm[t]];
    for (int j = 0; j <= t; ++j) l[t][j] = l_prime[t][j] * qam_scale(job.qam[perm[j]]);
  }

  // Tree search
  const double original = job.alpha / 256.0 * n_rx * n0;
  double radius = original;
  bool nearest = false;
  std::vector<Node> survivors(1);

  auto nearest_of = [&](const Node& parent, int t) {
    Complex pc = z[t];
    for (int j = 0; j < t; ++j) pc -= l[t][j] * Complex(parent.x[j].i, parent.x[j].q);
    const Complex u = pc / l[t][t];
    Node child = parent;
    child.x[t] = {qam_slice(qam[t], u.real()), qam_slice(qam[t], u.imag())};
    child.metric = parent.metric + std::norm(pc - l[t][t] * Complex(child.x[t].i, child.x[t].q));
    return child;
  };

  for (int t = 0; t < n; ++t) {
    std::vector<Node> children;
    if (nearest) {
      children.push_back(nearest_of(survivors[0], t));
      radius = children[0].metric + original;
    } else {
      const int max_coord = qam_max_coord(qam[t]);
      for (int attempt = 0; attempt < 2 && children.empty(); ++attempt) {
        if (attempt == 1) {
          ++result.retries;
          radius *= 2.0;
        }
        for (const Node& parent : survivors) {
          Complex pc = z[t];
          for (int j = 0; j < t; ++j) pc -= l[t][j] * Complex(parent.x[j].i, parent.x[j].q);
          for (int i = -max_coord; i <= max_coord; i += 2) {
            for (int q = -max_coord; q <= max_coord; q += 2) {
              const double metric = parent.metric + std::norm(pc - l[t][t] * Complex(i, q));
              if (metric > radius) continue;
              Node child = parent;
              child.x[t] = {i, q};
              child.metric = metric;
              children.push_back(child);
            }
          }
        }
      }
      if (children.empty()) {
        ++result.fallbacks;
        nearest = true;
        const auto best = std::min_element(survivors.begin(), survivors.end(),
                                           [](const Node& a, const Node& b) { return a.metric < b.metric; });
        children.push_back(nearest_of(*best, t));
        radius = children[0].metric + original;
      }
    }
    const size_t keep = std::min(children.size(), static_cast<size_t>(job.k));
    std::partial_sort(children.begin(), children.begin() + keep, children.end(),
                      [](const Node& a, const Node& b) { return a.metric < b.metric; });
    children.resize(keep);
    survivors = std::move(children);
  }

  // Max-log LLRs over the leaves
  std::vector<int> offset(n);
  int n_bits = 0;
  for (int layer = 0; layer < n; ++layer) {
    offset[layer] = n_bits;
    n_bits += qam_bits(job.qam[layer]);
  }
  auto bias = [&](const Node& leaf) {
    if (!job.mmse) return 0.0;
    double total = 0.0;
    for (int t = 0; t < n; ++t) {
      const double c = qam_scale(qam[t]);
      total += n0 * c * c * (leaf.x[t].i * leaf.x[t].i + leaf.x[t].q * leaf.x[t].q);
    }
    return total;
  };

  constexpr double kUnset = std::numeric_limits<double>::infinity();
  std::vector<std::array<double, 2>> table(n_bits, {kUnset, kUnset});
  double best = kUnset;
  const Node* best_leaf = nullptr;
  for (const Node& leaf : survivors) {
    const double metric = leaf.metric - bias(leaf);
    if (metric < best) {
      best = metric;
      best_leaf = &leaf;
    }
    for (int t = 0; t < n; ++t) {
      const int layer = perm[t];
      const uint32_t bits = qam_demap(qam[t], leaf.x[t]);
      for (int b = 0; b < qam_bits(qam[t]); ++b) {
        auto& cell = table[offset[layer] + b][(bits >> b) & 1];
        cell = std::min(cell, metric);
      }
    }
  }

  double fill = radius - bias(*best_leaf);
  if (job.fill == Fill::kWorst) {
    fill = best;
    for (const auto& cell : table) {
      for (double value : cell) {
        if (value != kUnset) fill = std::max(fill, value);
      }
    }
  }

  const double gain = job.gain / 4096.0;
  result.llr.resize(n_bits);
  result.hard_bits.resize(n_bits);
  for (int bit = 0; bit < n_bits; ++bit) {
    const double metric0 = table[bit][0] == kUnset ? fill : table[bit][0];
    const double metric1 = table[bit][1] == kUnset ? fill : table[bit][1];
    result.llr[bit] = gain * (metric1 - metric0) / n0;
  }
  for (int t = 0; t < n; ++t) {
    const uint32_t bits = qam_demap(qam[t], best_leaf->x[t]);
    for (int b = 0; b < qam_bits(qam[t]); ++b) result.hard_bits[offset[perm[t]] + b] = (bits >> b) & 1;
  }
  return result;
}

}  // namespace pra
