#pragma once

#include <cstdint>
#include <vector>

#include "pra_types.h"

namespace pra {

// Point of the odd-integer grid, coordinates -M..M
struct Point {
  int i = 0;
  int q = 0;
};

inline bool operator==(const Point& a, const Point& b) { return a.i == b.i && a.q == b.q; }
inline bool operator!=(const Point& a, const Point& b) { return !(a == b); }

int qam_max_coord(Qam qam);  // M = 1, 3, 7, 15
int qam_points(Qam qam);     // 4, 16, 64, 256
double qam_scale(Qam qam);   // c = 1/sqrt(2), 1/sqrt(10), 1/sqrt(42), 1/sqrt(170)
uint32_t qam_c2(Qam qam);    // c^2 as u0.20

// Gray mapping, bit b of the symbol in bit b of the word
Point qam_map(Qam qam, uint32_t bits);
uint32_t qam_demap(Qam qam, Point point);

// 8-bit storage: I index in 7:4, Q index in 3:0, coordinate 2 * index - 15
uint8_t sym_index(Point point);
Point sym_point(uint8_t index);

// Rings by increasing |x|^2, points counter-clockwise from the smallest angle in [0, 2 pi)
struct Ring {
  int rho2 = 0;
  std::vector<Point> points;
};

struct RingPos {
  int ring = 0;
  int index = 0;
};

const std::vector<Ring>& qam_rings(Qam qam);
RingPos qam_ring_pos(Qam qam, Point point);

// Nearest grid point of a real coordinate, clamped to -M..M
int qam_slice(Qam qam, double value);

}  // namespace pra
