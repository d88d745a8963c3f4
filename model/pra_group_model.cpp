#include "pra_group_model.h"

#include <algorithm>
#include <array>
#include <cmath>

#include "pra_fixed.h"
#include "pra_qam.h"

namespace pra {

namespace {

constexpr int kLW = 24;
constexpr int kMW = 32;
constexpr int kAW = 18;
constexpr int kAFrac = 16;
constexpr int kZW = 24;
constexpr int kMetricW = 24;

const uint32_t kSegRecip[17] = {0,    65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192,
                                7282, 6554,  5958,  5461,  5041,  4681,  4369,  4096};

int leading_one(i128 value) {
  int position = -1;
  while (value > 0) {
    value >>= 1;
    ++position;
  }
  return position;
}

}  // namespace

// GRAM
GramResult gram_model(const Job& job, const ChannelCols& h) {
  GramResult result;
  result.job = job;
  const int n = job.n_layers;

  // C = 4 H^H H (+ n0 on the diagonal) at 32 fraction bits, exact
  Square c{};
  for (int row = 0; row < n; ++row) {
    for (int col = row; col < n; ++col) {
      CplxWide sum;
      for (int ant = 0; ant < job.n_rx; ++ant) {
        sum = cadd(sum, cmul_conj(CplxWide{h[row][ant].re, h[row][ant].im}, CplxWide{h[col][ant].re, h[col][ant].im}));
      }
      c[row][col] = {static_cast<int64_t>(4 * sum.re), static_cast<int64_t>(4 * sum.im)};
    }
    if (job.mmse) c[row][row].re += job.n0;
  }

  // Even exponent from the leading one of the largest diagonal
  int64_t diag_max = 0;
  for (int row = 0; row < n; ++row) diag_max = std::max(diag_max, c[row][row].re);
  const int exp = diag_max == 0 ? 30 : 30 - 2 * (leading_one(diag_max) / 2);
  result.exp = exp;

  for (int row = 0; row < n; ++row) {
    for (int col = row; col < n; ++col) {
      result.g[row][col] = {static_cast<int64_t>(round_shift(c[row][col].re, 2 - exp)),
                            static_cast<int64_t>(round_shift(c[row][col].im, 2 - exp))};
    }
  }
  return result;
}

// CHOL
namespace {

constexpr int kWorkW = 48;
constexpr int kLPrimeW = 33;
constexpr int64_t kPivotFloor = 24576;

const int kInverseWeight[4] = {2, 10, 42, 170};
const int64_t kScale24[4] = {11863283, 5305422, 2588781, 1286754};

// Reciprocal square root table, index 64..255
const std::array<uint32_t, 256>& rsqrt_table() {
  static const std::array<uint32_t, 256> table = [] {
    std::array<uint32_t, 256> t{};
    for (int i = 64; i < 256; ++i) t[i] = static_cast<uint32_t>(std::lround(32768.0 / std::sqrt((i + 0.5) / 256.0)));
    return t;
  }();
  return table;
}

}  // namespace

Rsqrt rsqrt(int64_t x) {
  Rsqrt result;
  const int p = leading_one(x);
  result.a = p / 2;
  const i128 m = i128{x} << (46 - 2 * result.a);
  const int index = static_cast<int>((m >> 40) & 255);
  i128 y = i128{rsqrt_table()[index]} << 15;
  const i128 m32 = m >> 16;
  for (int step = 0; step < 2; ++step) {
    const i128 sq = round_shift(y * y, 30);
    const i128 b = round_shift(m32 * sq, 32);
    const i128 c = (i128{3} << 30) - b;
    y = round_shift(y * c, 31);
  }
  result.y = static_cast<int64_t>(y);
  return result;
}

namespace {

i128 scale(i128 value, const Rsqrt& r) { return sat_signed(round_shift(value * r.y, 16 + r.a), kWorkW); }

CplxWide scale(const CplxWide& value, const Rsqrt& r) { return {scale(value.re, r), scale(value.im, r)}; }

// The negated imaginary part saturates, so conj of -2^47 gives 2^47 - 1
CplxWide conj(const CplxWide& value) { return {value.re, sat_signed(-value.im, kWorkW)}; }

CplxWide sat_work(const CplxWide& value) { return {sat_signed(value.re, kWorkW), sat_signed(value.im, kWorkW)}; }

// u_i conj(u_j), each part rounded once at 30 fraction bits
CplxWide outer(const CplxWide& ui, const CplxWide& uj) {
  return {round_shift(ui.re * uj.re + ui.im * uj.im, 30), round_shift(ui.im * uj.re - ui.re * uj.im, 30)};
}

// Hermitian working matrix, lower triangle held
struct Work {
  std::array<std::array<CplxWide, kMaxLayers>, kMaxLayers> x{};
  CplxWide get(int i, int j) const { return i >= j ? x[i][j] : conj(x[j][i]); }
};

int64_t floor_pivot(i128 value, bool& flagged) {
  if (value < kPivotFloor) {
    flagged = true;
    return kPivotFloor;
  }
  return static_cast<int64_t>(value);
}

void sweep(Work& w, int n, bool& flagged) {
  for (int k = 0; k < n; ++k) {
    const Rsqrt r = rsqrt(floor_pivot(w.x[k][k].re, flagged));
    std::array<CplxWide, kMaxLayers> u{};
    for (int i = 0; i < n; ++i) {
      if (i != k) u[i] = scale(w.get(i, k), r);
    }
    for (int i = 0; i < n; ++i) {
      for (int j = 0; j <= i; ++j) {
        if (i == k || j == k) continue;
        w.x[i][j] = sat_work(csub(w.x[i][j], outer(u[i], u[j])));
      }
    }
    for (int i = 0; i < n; ++i) {
      if (i > k) w.x[i][k] = scale(u[i], r);
      if (i < k) w.x[k][i] = conj(scale(u[i], r));
    }
    w.x[k][k] = {sat_signed(-round_shift(i128{r.y} * r.y, 2 + 2 * r.a), kWorkW), 0};
  }
}

void group_scalars(Context& ctx) {
  const Job& job = ctx.job;
  const int e = ctx.exp;
  const int64_t n0_s = std::min<int64_t>(static_cast<int64_t>(round_shift(job.n0, 16 - e)), max_unsigned(kMetricW));
  const i128 product = i128{job.alpha} * job.n_rx * job.n0;
  ctx.radius = static_cast<uint32_t>(sat_unsigned(round_shift(product, 24 - e), kMetricW));
  ctx.seg_step = static_cast<uint32_t>(round_shift(i128{ctx.radius} * kSegRecip[std::clamp(job.segments, 0, 16)], 16));
  for (int depth = 0; depth < kMaxLayers; ++depth) {
    ctx.bias[depth] = job.mmse && depth < job.n_layers
                          ? static_cast<uint32_t>(round_shift(i128{n0_s} * qam_c2(job.qam[ctx.perm[depth]]), 20))
                          : 0;
  }

  // LLR scale gain / N0_s from the reciprocal square root of n0
  if (job.n0 == 0) {
    ctx.scale_mant = 65535;
    ctx.scale_exp = 127;
  } else if (job.gain == 0) {
    ctx.scale_mant = 0;
    ctx.scale_exp = 0;
  } else {
    const Rsqrt r = rsqrt(job.n0);
    const i128 q = round_shift(i128{r.y} * r.y, 30);
    const i128 p = i128{job.gain} * q;
    int b = leading_one(p);
    i128 mant = round_shift(p, b - 15);
    if (mant == (i128{1} << 16)) {
      mant = i128{1} << 15;
      ++b;
    }
    ctx.scale_mant = static_cast<uint16_t>(mant);
    ctx.scale_exp = b - 28 - 2 * r.a - e;
  }
}

}  // namespace

Context chol_model(const GramResult& gram) {
  Context ctx;
  const Job& job = gram.job;
  const int n = job.n_layers;
  ctx.job = job;
  ctx.exp = gram.exp;
  bool flagged = false;

  // Phase 1: sweep G and G minus the loading
  Work x, unloaded;
  const i128 load = job.mmse ? sat_signed(round_shift(job.n0, 2 - gram.exp), kWorkW) : 0;
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j <= i; ++j) {
      x.x[i][j] = conj(to_wide(gram.g[j][i]));
      unloaded.x[i][j] = x.x[i][j];
    }
    unloaded.x[i][i].re -= load;
  }
  sweep(x, n, flagged);
  sweep(unloaded, n, flagged);

  // Phase 2: pivoted factor of W = G^-1
  Work w;
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j <= i; ++j) w.x[i][j] = sat_work({-x.x[i][j].re, -x.x[i][j].im});
  }
  std::array<bool, kMaxLayers> active{};
  for (int i = 0; i < n; ++i) active[i] = true;
  std::array<Rsqrt, kMaxLayers> pivot_rsqrt{};
  std::array<std::array<CplxWide, kMaxLayers>, kMaxLayers> m_layer{};  // [layer][depth]
  for (int t = 0; t < n; ++t) {
    int k = t;
    if (!job.downlink) {
      k = -1;
      i128 best = 0;
      for (int i = 0; i < n; ++i) {
        if (!active[i]) continue;
        const i128 key = w.x[i][i].re * kInverseWeight[static_cast<int>(job.qam[i])];
        if (k < 0 || key < best) {
          k = i;
          best = key;
        }
      }
    }
    ctx.perm[t] = k;
    const int64_t d = floor_pivot(w.x[k][k].re, flagged);
    const Rsqrt r = rsqrt(d);
    pivot_rsqrt[t] = r;
    std::array<CplxWide, kMaxLayers> u{};
    for (int i = 0; i < n; ++i) u[i] = i == k ? CplxWide{scale(i128{d}, r), 0} : scale(w.get(i, k), r);
    for (int i = 0; i < n; ++i) m_layer[i][t] = u[i];
    for (int i = 0; i < n; ++i) {
      for (int j = 0; j <= i; ++j) {
        if (i == k || j == k) continue;
        w.x[i][j] = sat_work(csub(w.x[i][j], outer(u[i], u[j])));
      }
    }
    for (int i = 0; i < n; ++i) {
      if (i >= k) w.x[i][k] = {};
      if (i <= k) w.x[k][i] = {};
    }
    active[k] = false;
  }
  for (int t = n; t < kMaxLayers; ++t) ctx.perm[t] = t;

  // M in depth order
  std::array<std::array<CplxWide, kMaxLayers>, kMaxLayers> m{};
  for (int s = 0; s < n; ++s) {
    for (int t = 0; t < n; ++t) m[s][t] = m_layer[ctx.perm[s]][t];
  }

  // Phase 3: L' = M^-1 by substitution
  std::array<std::array<CplxWide, kMaxLayers>, kMaxLayers> l_prime{};
  for (int i = 0; i < n; ++i) {
    const Rsqrt& r = pivot_rsqrt[i];
    l_prime[i][i] = {sat_signed(scale(i128{1} << 30, r), kLPrimeW), 0};
    for (int j = 0; j < i; ++j) {
      CplxWide acc;
      for (int k = j; k < i; ++k) acc = cadd(acc, cmul(m[i][k], l_prime[k][j]));
      const CplxWide v = sat_work({round_shift(acc.re, 30), round_shift(acc.im, 30)});
      const CplxWide scaled = scale(v, r);
      l_prime[i][j] = {sat_signed(-scaled.re, kLPrimeW), sat_signed(-scaled.im, kLPrimeW)};
    }
  }

  // Outputs
  for (int s = 0; s < n; ++s) {
    for (int t = 0; t < n; ++t) {
      ctx.m[s][t] = round_sat(m[s][t], 7, kMW);
      if (t <= s) {
        const int64_t c24 = kScale24[static_cast<int>(job.qam[ctx.perm[t]])];
        ctx.l[s][t] = {round_sat(l_prime[s][t].re * c24, 32, kLW), round_sat(l_prime[s][t].im * c24, 32, kLW)};
      }
    }
  }
  ctx.rank_deficient = flagged;
  group_scalars(ctx);
  return ctx;
}

// WHITEN
WhitenResult whiten_model(const Context& ctx, const ChannelCols& h, const Samples& y) {
  WhitenResult result;
  result.a_frac = kAFrac;
  const int n = ctx.job.n_layers;
  const int n_rx = ctx.job.n_rx;
  const int half_exp = ctx.exp / 2;

  // A = conj(S) 2^(e/2), S exact at 38 fraction bits
  const int a_shift = 22 - half_exp;
  for (int depth = 0; depth < n; ++depth) {
    for (int ant = 0; ant < n_rx; ++ant) {
      CplxWide sum;
      for (int j = depth; j < n; ++j) {
        const Cplx16& tap = h[ctx.perm[j]][ant];
        sum = cadd(sum, cmul(to_wide(ctx.m[j][depth]), CplxWide{tap.re, tap.im}));
      }
      result.a[depth][ant] = {round_sat(sum.re, a_shift, kAW), round_sat(-sum.im, a_shift, kAW)};
    }
  }

  // z = 2^(e/2) A y, exact at 31 fraction bits before one rounding
  const int z_shift = 12 - half_exp;
  for (int re = 0; re < static_cast<int>(y.size()); ++re) {
    Vector vector;
    vector.re = re;
    vector.last = re + 1 == static_cast<int>(y.size());
    for (int depth = 0; depth < n; ++depth) {
      CplxWide sum;
      for (int ant = 0; ant < n_rx; ++ant) {
        sum = cadd(sum, cmul(to_wide(result.a[depth][ant]), CplxWide{y[re][ant].re, y[re][ant].im}));
      }
      vector.z[depth] = round_sat(sum, z_shift, kZW);
    }
    result.vectors.push_back(vector);
  }
  return result;
}

// GROUP
GroupResult group_model(const Job& job, const ChannelCols& h, const Samples& y) {
  GroupResult result;
  result.re_count = static_cast<int>(y.size());
  if (result.re_count == 0) return result;
  result.loaded = true;
  result.ctx = chol_model(gram_model(job, h));
  result.vectors = whiten_model(result.ctx, h, y).vectors;
  return result;
}

}  // namespace pra

// FLAT ENTRY FOR PYTHON
extern "C" int pra_group_model_flat(const int64_t* job_fields, const int16_t* h, const int16_t* y,
                                    int re_count, int64_t* out) {
  using namespace pra;
  Job job;
  job.downlink = job_fields[0] != 0;
  job.n_rx = static_cast<int>(job_fields[1]);
  job.n_layers = static_cast<int>(job_fields[2]);
  for (int layer = 0; layer < kMaxLayers; ++layer) job.qam[layer] = static_cast<Qam>(job_fields[3 + layer] & 3);
  job.k = static_cast<int>(job_fields[11]);
  job.segments = static_cast<int>(job_fields[12]);
  job.alpha = static_cast<uint16_t>(job_fields[13]);
  job.n0 = static_cast<uint32_t>(job_fields[14]);
  job.gain = static_cast<uint16_t>(job_fields[15]);
  job.group_size = static_cast<int>(job_fields[16]);
  job.mmse = job_fields[17] != 0;
  job.fill = job_fields[18] != 0 ? Fill::kWorst : Fill::kClamped;
  if (job.n_layers < 1 || job.n_layers > kMaxLayers || job.n_rx < 1 || job.n_rx > kMaxRx ||
      re_count < 0 || re_count > kMaxGroupSize) {
    return 1;
  }

  ChannelCols cols(job.n_layers, std::vector<Cplx16>(job.n_rx));
  for (int layer = 0; layer < job.n_layers; ++layer) {
    for (int ant = 0; ant < job.n_rx; ++ant) {
      cols[layer][ant] = {h[2 * (layer * job.n_rx + ant)], h[2 * (layer * job.n_rx + ant) + 1]};
    }
  }
  Samples samples(re_count, std::vector<Cplx16>(job.n_rx));
  for (int re = 0; re < re_count; ++re) {
    for (int ant = 0; ant < job.n_rx; ++ant) {
      samples[re][ant] = {y[2 * (re * job.n_rx + ant)], y[2 * (re * job.n_rx + ant) + 1]};
    }
  }

  GroupResult group;
  WhitenResult whiten;
  if (re_count > 0) {
    group = group_model(job, cols, samples);
    whiten = whiten_model(group.ctx, cols, samples);
  } else {
    group.ctx = chol_model(gram_model(job, cols));
    whiten = whiten_model(group.ctx, cols, samples);
  }
  const Context& ctx = group.ctx;

  int64_t* word = out;
  *word++ = group.loaded;
  *word++ = ctx.exp;
  *word++ = ctx.rank_deficient;
  *word++ = group.re_count;
  *word++ = whiten.a_frac;
  word += 3;
  for (int depth = 0; depth < kMaxLayers; ++depth) *word++ = ctx.perm[depth];
  *word++ = ctx.radius;
  *word++ = ctx.seg_step;
  *word++ = ctx.scale_mant;
  *word++ = ctx.scale_exp;
  for (int depth = 0; depth < kMaxLayers; ++depth) *word++ = ctx.bias[depth];
  for (const auto& row : ctx.l) {
    for (const auto& value : row) {
      *word++ = value.re;
      *word++ = value.im;
    }
  }
  for (const auto& row : ctx.m) {
    for (const auto& value : row) {
      *word++ = value.re;
      *word++ = value.im;
    }
  }
  word += 2;
  for (int re = 0; re < kMaxGroupSize; ++re) {
    for (int depth = 0; depth < kMaxLayers; ++depth) {
      const bool present = re < static_cast<int>(whiten.vectors.size());
      *word++ = present ? whiten.vectors[re].z[depth].re : 0;
      *word++ = present ? whiten.vectors[re].z[depth].im : 0;
    }
  }
  for (int depth = 0; depth < kMaxLayers; ++depth) {
    for (int ant = 0; ant < kMaxRx; ++ant) {
      *word++ = whiten.a[depth][ant].re;
      *word++ = whiten.a[depth][ant].im;
    }
  }
  return 0;
}
