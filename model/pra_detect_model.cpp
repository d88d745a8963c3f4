#include "pra_detect_model.h"

#include <algorithm>
#include <cmath>

#include "pra_fixed.h"

namespace pra {

namespace {

constexpr int kZFrac = 19;
constexpr int kLFrac = 22;
constexpr int kPcW = 24;
constexpr int kPcFrac = 18;
constexpr int kQW = 32;

Qam depth_qam(const Context& ctx, int depth) { return ctx.job.qam[ctx.perm[depth]]; }

}  // namespace

// PC BLOCK
PcTerms pc_block(const StageVec& vec, const Path& survivor) {
  PcTerms terms;
  const int t = vec.depth;

  i128 re = i128{vec.zt.re} << (kLFrac - kZFrac);
  i128 im = i128{vec.zt.im} << (kLFrac - kZFrac);
  for (int j = 0; j < t; ++j) {
    const Point x = sym_point(survivor.sym[j]);
    const CplxFx& l = vec.row[j];
    re -= i128{l.re} * x.i - i128{l.im} * x.q;
    im -= i128{l.re} * x.q + i128{l.im} * x.i;
  }
  terms.pc = {round_sat(re, kLFrac - kPcFrac, kPcW), round_sat(im, kLFrac - kPcFrac, kPcW)};

  terms.ltt = std::max<int64_t>(vec.row[t].re, 0);
  terms.q = {round_sat(i128{terms.ltt} * terms.pc.re, kLFrac, kQW),
             round_sat(i128{terms.ltt} * terms.pc.im, kLFrac, kQW)};
  terms.pc2 = static_cast<int64_t>(
      round_shift(i128{terms.pc.re} * terms.pc.re + i128{terms.pc.im} * terms.pc.im, 2 * kPcFrac - 16));
  terms.l2 = static_cast<int64_t>(round_shift(i128{terms.ltt} * terms.ltt, 2 * kLFrac - 20));

  cordic(terms);
  terms.nearest = nearest_point(terms, vec.qam);
  return terms;
}

int64_t ring_term(const PcTerms& terms, int rho2) {
  return static_cast<int64_t>(round_shift(i128{terms.l2} * rho2, 4));
}

uint32_t child_metric(const PcTerms& terms, uint32_t parent_metric, Point point) {
  const i128 cross18 = 2 * (i128{terms.q.re} * point.i + i128{terms.q.im} * point.q);
  const int64_t cross = static_cast<int64_t>(round_shift(cross18, 2));
  int64_t delta = terms.pc2 + ring_term(terms, point.i * point.i + point.q * point.q) - cross;
  if (delta < 0) delta = 0;
  return sat_metric(uint64_t{parent_metric} + static_cast<uint64_t>(delta));
}

// Boundaries sit at l_tt times the even integers, and a tie goes to the upper point
Point nearest_point(const PcTerms& terms, Qam qam) {
  const int max_coord = qam_max_coord(qam);
  auto slice = [&](int64_t value) {
    const i128 scaled = i128{value} << (kLFrac - kPcFrac);
    int count = 0;
    for (int even = -max_coord + 1; even < max_coord; even += 2) count += scaled >= i128{terms.ltt} * even;
    return -max_coord + 2 * count;
  };
  return {slice(terms.pc.re), slice(terms.pc.im)};
}

// RING SEARCH
namespace {

constexpr int kCordicSteps = 12;
constexpr int64_t kCordicAngle[kCordicSteps] = {131072, 77376, 40884, 20753, 10417, 5213,
                                                2607,   1304,  652,   326,   163,   81};
constexpr int64_t kCordicGain = 39797;

struct RingConstants {
  std::vector<int64_t> root;                 // S_k = round(sqrt(rho2_k) * 2^16)
  std::vector<std::vector<int64_t>> bounds;  // sector bounds of the first quadrant, 2^14 a quarter turn
};

RingConstants build_constants(Qam qam) {
  RingConstants constants;
  for (const Ring& ring : qam_rings(qam)) {
    constants.root.push_back(std::llround(std::sqrt(static_cast<double>(ring.rho2)) * 65536.0));
    const size_t quarter = ring.points.size() / 4;
    std::vector<int64_t> bounds;
    for (size_t j = 0; j + 1 < quarter; ++j) {
      const double phi = std::atan2(ring.points[j].q, ring.points[j].i);
      const double next = std::atan2(ring.points[j + 1].q, ring.points[j + 1].i);
      bounds.push_back(static_cast<int64_t>(std::floor(16384.0 * (phi + next) / M_PI + 0.5)));
    }
    constants.bounds.push_back(bounds);
  }
  return constants;
}

const RingConstants& ring_constants(Qam qam) {
  static const std::array<RingConstants, 4> all = {build_constants(Qam::kQpsk), build_constants(Qam::k16),
                                                   build_constants(Qam::k64), build_constants(Qam::k256)};
  return all[static_cast<int>(qam)];
}

int64_t ring_reach_radius(const PcTerms& terms, Qam qam, int ring) {
  return (terms.ltt * ring_constants(qam).root[ring] + (int64_t{1} << 25)) >> 26;
}

}  // namespace

void cordic(PcTerms& terms) {
  int64_t x = std::abs(terms.pc.re) << 2;
  int64_t y = std::abs(terms.pc.im) << 2;
  int64_t z = 0;
  for (int i = 0; i < kCordicSteps; ++i) {
    const int64_t x_shift = x >> i;
    const int64_t y_shift = y >> i;
    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += kCordicAngle[i];
    } else {
      x -= y_shift;
      y += x_shift;
      z -= kCordicAngle[i];
    }
  }

  // Quadrant fold
  const bool re_negative = terms.pc.re < 0;
  const bool im_negative = terms.pc.im < 0;
  int64_t turn = z;
  if (re_negative && !im_negative) turn = (int64_t{1} << 19) - z;
  if (re_negative && im_negative) turn = (int64_t{1} << 19) + z;
  if (!re_negative && im_negative) turn = (int64_t{1} << 20) - z;
  turn &= (int64_t{1} << 20) - 1;
  terms.angle = ((turn + 8) >> 4) & 0xffff;
  terms.magnitude = (x * kCordicGain + (int64_t{1} << 23)) >> 24;
}

int first_outer_ring(const PcTerms& terms, Qam qam) {
  const int rings = static_cast<int>(qam_rings(qam).size());
  int k0 = 0;
  for (int ring = 0; ring < rings; ++ring) k0 += ring_reach_radius(terms, qam, ring) < terms.magnitude;
  return k0;
}

bool ring_reached(const PcTerms& terms, Qam qam, int ring, uint32_t parent_metric, uint32_t radius) {
  const int64_t room = static_cast<int64_t>(radius) - static_cast<int64_t>(parent_metric);
  if (room < 0) return false;
  const int64_t gap = terms.magnitude - ring_reach_radius(terms, qam, ring);
  return gap * gap <= room * 256;
}

int ring_start(const PcTerms& terms, Qam qam, int ring) {
  const auto& bounds = ring_constants(qam).bounds[ring];
  const int quarter = static_cast<int>(qam_rings(qam)[ring].points.size() / 4);
  const int64_t quadrant = terms.angle >> 14;
  const int64_t within = terms.angle & 0x3fff;
  int j0 = 0;
  for (int64_t bound : bounds) j0 += within >= bound;
  return static_cast<int>(quadrant) * quarter + j0;
}

// EXTENSION
std::vector<Examined> psk_walk(const PcTerms& terms, const StageVec& vec, uint32_t parent_metric,
                               const std::vector<int>& rings, bool stop_at_unreached) {
  std::vector<Examined> examined;
  const auto& table = qam_rings(vec.qam);
  for (int ring : rings) {
    if (!ring_reached(terms, vec.qam, ring, parent_metric, vec.radius)) {
      if (stop_at_unreached) break;
      continue;
    }
    const auto& points = table[ring].points;
    const int n = static_cast<int>(points.size());
    const int start = ring_start(terms, vec.qam, ring);

    auto visit = [&](int offset) {
      const Point point = points[((start + offset) % n + n) % n];
      const uint32_t metric = child_metric(terms, parent_metric, point);
      const bool passed = metric <= vec.radius;
      examined.push_back({point, metric, passed});
      return passed;
    };

    visit(0);
    int plus = 0;
    int minus = 0;
    bool plus_open = n / 2 > 0;
    bool minus_open = n / 2 - 1 > 0;
    while (plus_open || minus_open) {
      if (plus_open) {
        ++plus;
        plus_open = visit(plus) && plus < n / 2;
      }
      if (minus_open) {
        ++minus;
        minus_open = visit(-minus) && minus < n / 2 - 1;
      }
    }
  }
  return examined;
}

ExtendResult extend_attempt(const StageVec& vec, const std::vector<Path>& survivors) {
  ExtendResult result;
  const int ring_count = static_cast<int>(qam_rings(vec.qam).size());

  auto child_of = [&](const Path& parent, Point point, uint32_t metric) {
    Path child = parent;
    child.metric = metric;
    child.sym[vec.depth] = sym_index(point);
    return child;
  };

  // Units A and B take alternate examinations, A first
  auto merge = [&](int block, const Path& parent, const std::vector<Examined>& a, const std::vector<Examined>& b) {
    result.examined += static_cast<int>(a.size() + b.size());
    result.load[block].examined += static_cast<int>(a.size() + b.size());
    result.load[block].survivors += 1;
    for (size_t i = 0; i < std::max(a.size(), b.size()); ++i) {
      if (i < a.size() && a[i].passed) result.children[block].push_back(child_of(parent, a[i].point, a[i].metric));
      if (i < b.size() && b[i].passed) result.children[block].push_back(child_of(parent, b[i].point, b[i].metric));
    }
  };

  // Nearest-point mode
  if (vec.nearest) {
    if (survivors.empty()) return result;
    const PcTerms terms = pc_block(vec, survivors[0]);
    const uint32_t metric = child_metric(terms, survivors[0].metric, terms.nearest);
    result.children[0].push_back(child_of(survivors[0], terms.nearest, metric));
    result.passed = 1;
    result.examined = 1;
    result.load[0] = {1, 1};
    return result;
  }

  for (size_t n = 0; n < survivors.size(); ++n) {
    const Path& parent = survivors[n];
    const PcTerms terms = pc_block(vec, parent);

    // Root dealing
    if (vec.root) {
      std::array<std::vector<int>, kPskUnits> unit_rings;
      for (int ring = 0; ring < ring_count; ++ring) unit_rings[ring % kPskUnits].push_back(ring);
      for (int block = 0; block < kPsBlocks; ++block) {
        merge(block, parent, psk_walk(terms, vec, parent.metric, unit_rings[2 * block], false),
              psk_walk(terms, vec, parent.metric, unit_rings[2 * block + 1], false));
      }
      continue;
    }

    // Outward and inward units
    const int k0 = first_outer_ring(terms, vec.qam);
    std::vector<int> outward;
    std::vector<int> inward;
    for (int ring = k0; ring < ring_count; ++ring) outward.push_back(ring);
    for (int ring = k0 - 1; ring >= 0; --ring) inward.push_back(ring);
    merge(static_cast<int>(n % kPsBlocks), parent, psk_walk(terms, vec, parent.metric, outward, true),
          psk_walk(terms, vec, parent.metric, inward, true));
  }

  for (const auto& block : result.children) result.passed += static_cast<int>(block.size());
  return result;
}

// SORTER
uint32_t seg_recip(int segments) {
  static const uint32_t table[17] = {0,    65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
                                     7282, 6554,  5958,  5461,  5041,  4681,  4369,  4096};
  return (segments >= 1 && segments <= 16) ? table[segments] : 0;
}

uint32_t sat_metric(uint64_t value) { return value > kMetricMax ? kMetricMax : static_cast<uint32_t>(value); }

uint32_t segment_step(uint32_t radius, int segments) {
  return static_cast<uint32_t>((uint64_t{radius} * seg_recip(segments) + (1u << 15)) >> 16);
}

void Sorter::clear() {
  for (auto& segment : entries_) segment.clear();
  drops_ = 0;
}

void Sorter::configure(const SortCfg& cfg) {
  cfg_ = cfg;
  radius_ = cfg.radius;
  step_ = cfg.seg_step;
}

uint64_t Sorter::threshold(int segment) const {
  if (segment == cfg_.segments - 1) return radius_;
  return uint64_t{step_} * static_cast<uint64_t>(segment + 1);
}

int Sorter::nominal_segment(uint32_t metric) const {
  for (int segment = 0; segment < cfg_.segments; ++segment) {
    if (metric <= threshold(segment)) return segment;
  }
  return cfg_.segments - 1;
}

int Sorter::place(const Path& child) {
  if (cfg_.nearest) {
    radius_ = sat_metric(uint64_t{child.metric} + cfg_.radius);
    step_ = segment_step(radius_, cfg_.segments);
  }
  if (child.metric > radius_) {
    ++drops_;
    return -1;
  }
  for (int segment = nominal_segment(child.metric); segment < cfg_.segments; ++segment) {
    if (count(segment) < segment_size()) {
      entries_[segment].push_back(child);
      return segment;
    }
  }
  ++drops_;
  return -1;
}

int Sorter::stored() const {
  int total = 0;
  for (const auto& segment : entries_) total += static_cast<int>(segment.size());
  return total;
}

// FETCH
std::vector<FetchRef> fetch_order(const std::array<Sorter, kPsBlocks>& banks, int k) {
  std::vector<FetchRef> order;
  const int segments = banks[0].segments();
  for (int segment = 0; segment < segments; ++segment) {
    int depth = 0;
    for (const auto& bank : banks) depth = std::max(depth, bank.count(segment));
    for (int index = 0; index < depth; ++index) {
      for (int bank = 0; bank < kPsBlocks; ++bank) {
        if (static_cast<int>(order.size()) == k) return order;
        if (index < banks[bank].count(segment)) order.push_back({bank, segment, index});
      }
    }
  }
  return order;
}

std::vector<Path> fetch_paths(const std::array<Sorter, kPsBlocks>& banks, int k) {
  std::vector<Path> paths;
  for (const auto& ref : fetch_order(banks, k)) paths.push_back(banks[ref.bank].at(ref.segment, ref.index));
  return paths;
}

// LLR UNIT
LlrResult llr_unit(const Context& ctx, const std::vector<Path>& leaves, uint32_t radius) {
  LlrResult result;
  const Job& job = ctx.job;
  const int n = job.n_layers;
  result.leaves = static_cast<int>(leaves.size());

  // Bit positions of each depth in the record
  std::array<int, kMaxLayers> layer_offset{};
  int n_bits = 0;
  for (int layer = 0; layer < n; ++layer) {
    layer_offset[layer] = n_bits;
    n_bits += qam_bits(job.qam[layer]);
  }

  auto bias_term = [&](const Path& leaf) {
    int64_t total = 0;
    for (int depth = 0; depth < n; ++depth) {
      const Point x = sym_point(leaf.sym[depth]);
      total += static_cast<int64_t>(ctx.bias[depth]) * (x.i * x.i + x.q * x.q);
    }
    return total;
  };

  // Metric table
  constexpr int64_t kUnset = INT64_MAX;
  std::vector<std::array<int64_t, 2>> table(n_bits, {kUnset, kUnset});
  int64_t best = kUnset;
  int best_index = -1;
  for (size_t index = 0; index < leaves.size(); ++index) {
    const Path& leaf = leaves[index];
    const int64_t metric = static_cast<int64_t>(leaf.metric) - bias_term(leaf);
    if (metric < best) {
      best = metric;
      best_index = static_cast<int>(index);
    }
    for (int depth = 0; depth < n; ++depth) {
      const int layer = ctx.perm[depth];
      const Qam qam = job.qam[layer];
      const uint32_t bits = qam_demap(qam, sym_point(leaf.sym[depth]));
      for (int b = 0; b < qam_bits(qam); ++b) {
        auto& cell = table[layer_offset[layer] + b][(bits >> b) & 1];
        cell = std::min(cell, metric);
      }
    }
  }
  if (best_index < 0) return result;
  result.best = leaves[best_index];

  // Fill
  int64_t fill = 0;
  if (job.fill == Fill::kClamped) {
    fill = static_cast<int64_t>(radius) - bias_term(result.best);
  } else {
    fill = best;
    for (const auto& cell : table) {
      for (int64_t value : cell) {
        if (value != kUnset) fill = std::max(fill, value);
      }
    }
  }

  // Scale and saturate
  result.record.llr.resize(n_bits);
  result.hard_bits.resize(n_bits);
  const int shift = 15 - ctx.scale_exp;
  for (int bit = 0; bit < n_bits; ++bit) {
    const int64_t metric0 = table[bit][0] == kUnset ? fill : table[bit][0];
    const int64_t metric1 = table[bit][1] == kUnset ? fill : table[bit][1];
    const i128 product = i128{metric1 - metric0} * ctx.scale_mant;
    const i128 value = shift > 0 ? (product + (i128{1} << (shift - 1))) >> shift : product << -shift;
    result.record.llr[bit] = static_cast<int8_t>(std::clamp<i128>(value, -127, 127));
  }
  for (int depth = 0; depth < n; ++depth) {
    const int layer = ctx.perm[depth];
    const Qam qam = job.qam[layer];
    const uint32_t bits = qam_demap(qam, sym_point(result.best.sym[depth]));
    for (int b = 0; b < qam_bits(qam); ++b) result.hard_bits[layer_offset[layer] + b] = (bits >> b) & 1;
  }
  return result;
}

// WHOLE VECTOR
StageVec stage_vec(const Context& ctx, const Vector& vec, int depth, uint32_t radius) {
  StageVec stage;
  stage.depth = depth;
  stage.qam = depth_qam(ctx, depth);
  stage.zt = vec.z[depth];
  for (int j = 0; j <= depth; ++j) stage.row[j] = ctx.l[depth][j];
  stage.radius = radius;
  return stage;
}

DetectResult detect(const Context& ctx, const Vector& vec) {
  DetectResult result;
  const Job& job = ctx.job;
  const int n = job.n_layers;
  const uint32_t original = ctx.radius;
  uint32_t radius = ctx.radius;
  uint32_t step = ctx.seg_step;
  bool nearest = false;

  std::vector<Path> survivors(1);
  std::array<Sorter, kPsBlocks> banks;

  for (int depth = 0; depth < n; ++depth) {
    StageStats& stats = result.stages[depth];
    for (auto& bank : banks) bank.clear();

    StageVec stage = stage_vec(ctx, vec, depth, radius);
    stage.root = depth == 0;
    ExtendResult extended;

    if (!nearest) {
      for (int attempt = 0; attempt < 2; ++attempt) {
        stage.radius = radius;
        extended = extend_attempt(stage, survivors);
        stats.fetched += static_cast<int>(survivors.size());
        stats.examined += extended.examined;
        stats.attempt_fetched[stats.attempts] = static_cast<int>(survivors.size());
        stats.load[stats.attempts++] = extended.load;
        stats.passed += extended.passed;
        if (extended.passed > 0) break;
        if (attempt == 0) {
          ++stats.retries;
          radius = sat_metric(uint64_t{radius} * 2);
          step = sat_metric(uint64_t{step} * 2);
        }
      }
    }

    // Fallback to the best fetched survivor
    if (!nearest && extended.passed == 0) {
      ++stats.fallbacks;
      nearest = true;
      size_t best = 0;
      for (size_t index = 1; index < survivors.size(); ++index) {
        if (survivors[index].metric < survivors[best].metric) best = index;
      }
      survivors = {survivors[best]};
      stats.fetched += 1;
    } else if (nearest) {
      stats.fetched += 1;
    }

    SortCfg cfg{nearest, nearest ? original : radius, step, job.segments};
    if (nearest) {
      stage.nearest = true;
      stage.root = false;
      extended = extend_attempt(stage, survivors);
      stats.examined += extended.examined;
      stats.passed += extended.passed;
      stats.attempt_fetched[stats.attempts] = 1;
      stats.load[stats.attempts++] = extended.load;
    }

    for (int block = 0; block < kPsBlocks; ++block) {
      banks[block].configure(cfg);
      for (const Path& child : extended.children[block]) banks[block].place(child);
      stats.stored += banks[block].stored();
      stats.dropped += banks[block].drops();
    }
    if (nearest) {
      radius = banks[0].radius();
      step = banks[0].seg_step();
    }

    survivors = fetch_paths(banks, job.k);
  }

  result.llr = llr_unit(ctx, survivors, radius);
  result.llr.record.re = vec.re;
  result.llr.record.last = vec.last;
  result.radius = radius;
  result.nearest = nearest;
  return result;
}

}  // namespace pra
