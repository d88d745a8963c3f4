// Dense complex matrix helpers of the reference models.
#pragma once

#include <complex>
#include <utility>
#include <vector>

namespace pra {

using ComplexMatrix = std::vector<std::vector<std::complex<double>>>;

// Gauss-Jordan with partial pivoting
inline ComplexMatrix inverse(ComplexMatrix a) {
  const int n = static_cast<int>(a.size());
  ComplexMatrix inv(n, std::vector<std::complex<double>>(n));
  for (int i = 0; i < n; ++i) inv[i][i] = 1.0;
  for (int col = 0; col < n; ++col) {
    int pivot = col;
    for (int row = col + 1; row < n; ++row) {
      if (std::abs(a[row][col]) > std::abs(a[pivot][col])) pivot = row;
    }
    std::swap(a[col], a[pivot]);
    std::swap(inv[col], inv[pivot]);
    const std::complex<double> scale = 1.0 / a[col][col];
    for (int k = 0; k < n; ++k) {
      a[col][k] *= scale;
      inv[col][k] *= scale;
    }
    for (int row = 0; row < n; ++row) {
      if (row == col) continue;
      const std::complex<double> factor = a[row][col];
      if (factor == 0.0) continue;
      for (int k = 0; k < n; ++k) {
        a[row][k] -= factor * a[col][k];
        inv[row][k] -= factor * inv[col][k];
      }
    }
  }
  return inv;
}

}  // namespace pra
