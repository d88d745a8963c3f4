#include "pra_qam.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <map>
#include <stdexcept>

namespace pra {

namespace {

int order_index(Qam qam) { return static_cast<int>(qam); }

// Amplitude of one axis from its bits a_0 (sign) .. a_{n-1}
int axis_coord(const std::array<int, 4>& axis_bits, int n) {
  int amplitude = 1;
  for (int k = n - 1; k >= 1; --k) {
    amplitude = (1 << (n - k)) - (1 - 2 * axis_bits[k]) * amplitude;
  }
  return (1 - 2 * axis_bits[0]) * amplitude;
}

struct Tables {
  std::vector<Ring> rings;
  std::map<std::pair<int, int>, RingPos> position;
  std::map<std::pair<int, int>, uint32_t> bits;
};

Tables build_tables(Qam qam) {
  Tables tables;
  const int bit_count = qam_bits(qam);
  for (uint32_t word = 0; word < (1u << bit_count); ++word) {
    Point point = qam_map(qam, word);
    tables.bits[{point.i, point.q}] = word;
  }

  const int max_coord = qam_max_coord(qam);
  std::map<int, std::vector<Point>> by_energy;
  for (int i = -max_coord; i <= max_coord; i += 2) {
    for (int q = -max_coord; q <= max_coord; q += 2) {
      by_energy[i * i + q * q].push_back({i, q});
    }
  }

  for (auto& [rho2, points] : by_energy) {
    auto angle = [](const Point& p) {
      double a = std::atan2(static_cast<double>(p.q), static_cast<double>(p.i));
      return a < 0.0 ? a + 2.0 * M_PI : a;
    };
    std::sort(points.begin(), points.end(),
              [&](const Point& a, const Point& b) { return angle(a) < angle(b); });
    const int ring = static_cast<int>(tables.rings.size());
    for (int index = 0; index < static_cast<int>(points.size()); ++index) {
      tables.position[{points[index].i, points[index].q}] = {ring, index};
    }
    tables.rings.push_back({rho2, points});
  }
  return tables;
}

const Tables& tables_of(Qam qam) {
  static const std::array<Tables, 4> all = {build_tables(Qam::kQpsk), build_tables(Qam::k16),
                                            build_tables(Qam::k64), build_tables(Qam::k256)};
  return all[order_index(qam)];
}

}  // namespace

int qam_max_coord(Qam qam) { return (1 << (order_index(qam) + 1)) - 1; }

int qam_points(Qam qam) { return 1 << qam_bits(qam); }

double qam_scale(Qam qam) {
  static const double scale[4] = {1.0 / std::sqrt(2.0), 1.0 / std::sqrt(10.0),
                                  1.0 / std::sqrt(42.0), 1.0 / std::sqrt(170.0)};
  return scale[order_index(qam)];
}

uint32_t qam_c2(Qam qam) {
  static const uint32_t c2[4] = {524288, 104858, 24966, 6168};
  return c2[order_index(qam)];
}

Point qam_map(Qam qam, uint32_t bits) {
  const int n = qam_bits(qam) / 2;
  std::array<int, 4> i_bits{};
  std::array<int, 4> q_bits{};
  for (int k = 0; k < n; ++k) {
    i_bits[k] = (bits >> (2 * k)) & 1;
    q_bits[k] = (bits >> (2 * k + 1)) & 1;
  }
  return {axis_coord(i_bits, n), axis_coord(q_bits, n)};
}

uint32_t qam_demap(Qam qam, Point point) {
  const auto& table = tables_of(qam).bits;
  auto found = table.find({point.i, point.q});
  if (found == table.end()) throw std::out_of_range("point not in constellation");
  return found->second;
}

uint8_t sym_index(Point point) {
  return static_cast<uint8_t>((((point.i + 15) / 2) << 4) | ((point.q + 15) / 2));
}

Point sym_point(uint8_t index) { return {2 * (index >> 4) - 15, 2 * (index & 15) - 15}; }

const std::vector<Ring>& qam_rings(Qam qam) { return tables_of(qam).rings; }

RingPos qam_ring_pos(Qam qam, Point point) {
  const auto& table = tables_of(qam).position;
  auto found = table.find({point.i, point.q});
  if (found == table.end()) throw std::out_of_range("point not in constellation");
  return found->second;
}

int qam_slice(Qam qam, double value) {
  const int max_coord = qam_max_coord(qam);
  int coord = 2 * static_cast<int>(std::floor(value / 2.0)) + 1;
  return std::clamp(coord, -max_coord, max_coord);
}

}  // namespace pra
