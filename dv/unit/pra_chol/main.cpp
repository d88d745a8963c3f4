#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "../../coverage/coverage_write.h"
#include "Vtb_pra_chol.h"
#include "tb_util.h"
#include "verilated.h"

namespace {

constexpr int kLayerIdxW = 3;
constexpr int kMetricW = 24;
constexpr int kLW = 24;
constexpr int kMW = 32;
constexpr int kGramW = 32;
constexpr long kWatchdog = 20000;  // cycles without progress
const long kLatency[9] = {0, 39, 75, 111, 147, 183, 219, 255, 291};  // input handshake to fact_valid_o
const double kTolerance = std::ldexp(1.0, -10);

struct Case {
  std::string name;
  pra::Job job;
  pra::ChannelCols h;
  int expect_rank = -1;     // -1 when either is fine
  int first_layer = -1;     // layer expected at depth 0
  bool accuracy = false;    // L and M within 2^-10 of double precision
};

struct InFlight {
  const Case* source = nullptr;
  pra::GramResult gram;
  pra::Context ctx;
  std::vector<uint32_t> job_bits;
  long accepted = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), top_(new Vtb_pra_chol(context)), rng_(seed) {}

  void fail(const std::string& text) {
    std::printf("tb_pra_chol: FAIL at cycle %ld: %s\n", cycle_, text.c_str());
    top_->final();
    std::exit(1);
  }

  // CLOCK
  void drive() {
    top_->gram_valid_i = offering_;
    top_->fact_ready_i = ready_;
    if (offering_) load_input(pending_.front());
    top_->clk_i = 0;
    top_->eval();
  }

  void step() {
    drive();
    const bool in_fire = top_->gram_valid_i && top_->gram_ready_o;
    const bool out_fire = top_->fact_valid_o && top_->fact_ready_i;
    if ((!top_->rst_ni || first_after_reset_) && (top_->gram_ready_o || top_->fact_valid_o)) {
      fail("handshake active in reset or in the first cycle after it");
    }
    if (top_->rst_ni && top_->fact_valid_o && !head_valid_ && !in_flight_.empty()) {
      const InFlight& head = in_flight_.front();
      const long latency = cycle_ - head.accepted;
      if (latency != kLatency[head.gram.job.n_layers]) {
        case_fail("case '" + head.source->name + "': fact_valid_o " + std::to_string(latency) +
                  " cycles after the input handshake, expected " + std::to_string(kLatency[head.gram.job.n_layers]));
      }
      head_valid_ = true;
      ++checks_;
    }
    if (top_->event_other_o) fail("event_o has a field other than rank_deficient set");
    if (top_->rst_ni) monitor_events(out_fire);
    if (out_fire) check_output();
    std::vector<uint32_t> job_bits;
    if (in_fire) job_bits = words(&top_->gram_job_o[0], 4);

    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    if (context_->gotFinish()) fail("simulation stopped by an assertion");
    ++cycle_;
    first_after_reset_ = false;

    if (in_fire) accept(std::move(job_bits));
    if (!offering_ && !pending_.empty() && top_->rst_ni && !rng_.chance(gap_)) offering_ = true;
    ready_ = !rng_.chance(stall_);
    if (cycle_ - progress_ > kWatchdog) fail("watchdog: no handshake for " + std::to_string(kWatchdog) + " cycles");
  }

  void reset(int cycles) {
    // Make a falling edge, because the design starts from random state
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    offering_ = false;
    for (int i = 0; i < cycles; ++i) step();
    top_->rst_ni = 1;
    first_after_reset_ = true;
    head_valid_ = false;
    in_flight_.clear();
    flags_owed_ = 0;
    progress_ = cycle_;
  }

  // STIMULUS
  void offer(const Case& source) {
    InFlight group;
    group.source = &source;
    group.gram = pra::gram_model(source.job, source.h);
    group.ctx = pra::chol_model(group.gram);
    pending_.push_back(group);
  }

  void load_input(const InFlight& group) {
    const pra::Job& job = group.gram.job;
    top_->job_seq_i = job.seq;
    top_->job_downlink_i = job.downlink;
    top_->job_n_rx_i = job.n_rx;
    top_->job_n_layers_i = job.n_layers;
    uint32_t qam = 0;
    for (int layer = 0; layer < pra::kMaxLayers; ++layer) qam |= static_cast<uint32_t>(job.qam[layer]) << (2 * layer);
    top_->job_qam_i = qam;
    top_->job_k_i = job.k;
    top_->job_segments_i = job.segments;
    top_->job_alpha_i = job.alpha;
    top_->job_n0_i = job.n0;
    top_->job_gain_i = job.gain;
    top_->job_group_size_i = job.group_size;
    top_->job_mmse_i = job.mmse;
    top_->job_fill_i = job.fill == pra::Fill::kWorst;
    top_->gram_exp_i = group.gram.exp & 63;
    uint32_t* g = &top_->gram_g_i[0];
    for (int row = 0; row < pra::kMaxLayers; ++row) {
      for (int col = 0; col < pra::kMaxLayers; ++col) {
        const int lsb = (row * pra::kMaxLayers + col) * 2 * kGramW;
        tb::put_bits(g, lsb, kGramW, static_cast<uint64_t>(group.gram.g[row][col].re));
        tb::put_bits(g, lsb + kGramW, kGramW, static_cast<uint64_t>(group.gram.g[row][col].im));
      }
    }
  }

  void accept(std::vector<uint32_t> job_bits) {
    InFlight group = pending_.front();
    pending_.pop_front();
    group.job_bits = std::move(job_bits);
    group.accepted = cycle_ - 1;
    in_flight_.push_back(group);
    offering_ = !pending_.empty() && !rng_.chance(gap_);
    progress_ = cycle_;
  }

  // CHECKS
  static std::vector<uint32_t> words(const uint32_t* data, int count) { return std::vector<uint32_t>(data, data + count); }

  void monitor_events(bool out_fire) {
    if (out_fire && top_->fact_rank_o) ++flags_owed_;
    if (top_->event_rank_o) {
      if (flags_owed_ == 0) fail("rank_deficient event without a flagged group on the output");
      --flags_owed_;
      ++checks_;
    }
  }

  void mismatch(const InFlight& group, const std::string& field, int64_t expected, int64_t seen) {
    if (mismatches_++ < 24) {
      std::printf("tb_pra_chol: case '%s' %s: expected %ld seen %ld\n", group.source->name.c_str(), field.c_str(),
                  static_cast<long>(expected), static_cast<long>(seen));
    }
  }

  void report_case(const InFlight& group) {
    const pra::Job& job = group.gram.job;
    std::printf("tb_pra_chol: stimulus: n_layers %d, n_rx %d, mmse %d, downlink %d, n0 %u, gain %u, qam", job.n_layers,
                job.n_rx, job.mmse, job.downlink, job.n0, job.gain);
    for (int layer = 0; layer < job.n_layers; ++layer) std::printf(" %d", static_cast<int>(job.qam[layer]));
    std::printf(", exp %d, G (s1.30 raw, upper triangle):\n", group.gram.exp);
    for (int row = 0; row < job.n_layers; ++row) {
      std::printf("tb_pra_chol:  ");
      for (int col = row; col < job.n_layers; ++col) {
        std::printf(" (%ld,%ld)", static_cast<long>(group.gram.g[row][col].re), static_cast<long>(group.gram.g[row][col].im));
      }
      std::printf("\n");
    }
    const int count = mismatches_;
    mismatches_ = 0;
    case_fail(std::to_string(count) + " fields differ from the model in case '" + group.source->name + "'");
  }

  void case_fail(const std::string& text) {
    if (!keep_going_) fail(text);
    std::printf("tb_pra_chol: %s\n", text.c_str());
    ++failed_cases_;
  }

  // With +keep_going every case is reported and the test fails at the end
  void set_keep_going(bool keep_going) { keep_going_ = keep_going; }
  int failed_cases() const { return failed_cases_; }

  void check_output() {
    if (in_flight_.empty()) fail("factorization without an input group");
    const InFlight group = in_flight_.front();
    in_flight_.pop_front();
    head_valid_ = false;
    const pra::Context& ctx = group.ctx;
    const int n = group.gram.job.n_layers;
    progress_ = cycle_;
    latencies_.push_back(cycle_ - group.accepted);
    output_cycles_.push_back(cycle_);

    const auto job_seen = words(&top_->fact_job_o[0], 4);
    if (job_seen != group.job_bits) fail("case '" + group.source->name + "' job differs from the input job");
    const int exp_raw = top_->fact_exp_o & 63;
    const int exp_seen = exp_raw >= 32 ? exp_raw - 64 : exp_raw;
    if (exp_seen != ctx.exp) mismatch(group, "exp", ctx.exp, exp_seen);
    if (top_->fact_rank_o != ctx.rank_deficient) mismatch(group, "rank_deficient", ctx.rank_deficient, top_->fact_rank_o);
    for (int t = 0; t < pra::kMaxLayers; ++t) {
      const int seen = static_cast<int>((top_->fact_perm_o >> (kLayerIdxW * t)) & 7);
      if (seen != ctx.perm[t]) mismatch(group, "perm[" + std::to_string(t) + "]", ctx.perm[t], seen);
    }
    if (top_->fact_radius_o != ctx.radius) mismatch(group, "radius", ctx.radius, top_->fact_radius_o);
    if (top_->fact_seg_step_o != ctx.seg_step) mismatch(group, "seg_step", ctx.seg_step, top_->fact_seg_step_o);
    if (top_->fact_scale_mant_o != ctx.scale_mant) mismatch(group, "llr_scale.mant", ctx.scale_mant, top_->fact_scale_mant_o);
    const int scale_exp = static_cast<int8_t>(top_->fact_scale_exp_o);
    if (scale_exp != ctx.scale_exp) mismatch(group, "llr_scale.exp", ctx.scale_exp, scale_exp);
    const uint32_t* bias = &top_->fact_bias_o[0];
    for (int t = 0; t < pra::kMaxLayers; ++t) {
      const int64_t seen = static_cast<int64_t>(tb::get_bits(bias, kMetricW * t, kMetricW));
      if (seen != ctx.bias[t]) mismatch(group, "bias[" + std::to_string(t) + "]", ctx.bias[t], seen);
    }
    const uint32_t* l = &top_->fact_l_o[0];
    const uint32_t* m = &top_->fact_m_o[0];
    tb::Matrix l_seen(n, std::vector<tb::Cd>(n)), m_seen(n, std::vector<tb::Cd>(n));
    for (int s = 0; s < pra::kMaxLayers; ++s) {
      for (int t = 0; t < pra::kMaxLayers; ++t) {
        const int lsb_l = (s * pra::kMaxLayers + t) * 2 * kLW;
        const int lsb_m = (s * pra::kMaxLayers + t) * 2 * kMW;
        const pra::CplxFx l_value{tb::get_signed(l, lsb_l, kLW), tb::get_signed(l, lsb_l + kLW, kLW)};
        const pra::CplxFx m_value{tb::get_signed(m, lsb_m, kMW), tb::get_signed(m, lsb_m + kMW, kMW)};
        const std::string at = "[" + std::to_string(s) + "][" + std::to_string(t) + "]";
        if (l_value.re != ctx.l[s][t].re) mismatch(group, "l" + at + ".re", ctx.l[s][t].re, l_value.re);
        if (l_value.im != ctx.l[s][t].im) mismatch(group, "l" + at + ".im", ctx.l[s][t].im, l_value.im);
        if (m_value.re != ctx.m[s][t].re) mismatch(group, "m" + at + ".re", ctx.m[s][t].re, m_value.re);
        if (m_value.im != ctx.m[s][t].im) mismatch(group, "m" + at + ".im", ctx.m[s][t].im, m_value.im);
        if (s < n && t < n) {
          const double c = pra::qam_scale(group.gram.job.qam[ctx.perm[t]]);
          l_seen[s][t] = tb::Cd(std::ldexp(static_cast<double>(l_value.re), -22), std::ldexp(static_cast<double>(l_value.im), -22)) / c;
          m_seen[s][t] = tb::Cd(std::ldexp(static_cast<double>(m_value.re), -23), std::ldexp(static_cast<double>(m_value.im), -23));
        }
      }
    }
    if (mismatches_ > 0) report_case(group);
    checks_ += 1;

    // Directed expectations and double precision
    const Case& source = *group.source;
    if (source.expect_rank >= 0 && top_->fact_rank_o != source.expect_rank) {
      case_fail("case '" + source.name + "': rank flag expected " + std::to_string(source.expect_rank) + " seen " +
           std::to_string(top_->fact_rank_o));
    }
    if (source.first_layer >= 0 && ctx.perm[0] != source.first_layer) {
      case_fail("case '" + source.name + "': depth 0 holds layer " + std::to_string(ctx.perm[0]) + ", expected " +
           std::to_string(source.first_layer));
    }
    if (source.accuracy) {
      tb::Matrix g(n, std::vector<tb::Cd>(n));
      for (int row = 0; row < n; ++row) {
        for (int col = row; col < n; ++col) {
          const tb::Cd value(std::ldexp(static_cast<double>(group.gram.g[row][col].re), -30),
                             std::ldexp(static_cast<double>(group.gram.g[row][col].im), -30));
          g[row][col] = value;
          g[col][row] = std::conj(value);
        }
      }
      std::vector<int> perm(ctx.perm.begin(), ctx.perm.begin() + n);
      const tb::DoubleFactor exact = tb::factor_double(g, perm);
      const double l_err = tb::rel_error(l_seen, exact.l);
      const double m_err = tb::rel_error(m_seen, exact.m);
      worst_l_ = std::max(worst_l_, l_err);
      worst_m_ = std::max(worst_m_, m_err);
      if (!(l_err <= kTolerance && m_err <= kTolerance)) {
        case_fail("case '" + source.name + "': against double precision, L error " + std::to_string(l_err) + ", M error " +
             std::to_string(m_err) + " (limit 2^-10)");
      }
      checks_ += 1;
    }
  }

  // RUNS
  void run_until_drained() {
    while (!pending_.empty() || !in_flight_.empty()) step();
    for (int i = 0; i < 4; ++i) step();
    if (flags_owed_ != 0) fail("a flagged group left without its rank_deficient event");
  }

  void measure(const std::vector<Case>& cases, const char* label) {
    const double gap = gap_, stall = stall_;
    gap_ = 0.0;
    stall_ = 0.0;
    latencies_.clear();
    output_cycles_.clear();
    for (const auto& source : cases) offer(source);
    offering_ = true;
    run_until_drained();
    long worst_latency = 0;
    for (long latency : latencies_) worst_latency = std::max(worst_latency, latency);
    const double per_group =
        static_cast<double>(output_cycles_.back() - output_cycles_.front()) / (output_cycles_.size() - 1);
    std::printf("tb_pra_chol: %s: %.1f cycles per group back to back, latency %ld cycles\n", label, per_group,
                worst_latency);
    if (std::string(label).find("4 layers") != std::string::npos) {
      std::printf("tb_pra_chol: four-layer budget 150 cycles per group: %s\n", per_group <= 150.0 ? "met" : "MISSED");
    }
    gap_ = gap;
    stall_ = stall;
  }

  // TOP
  Vtb_pra_chol* top() { return top_.get(); }
  tb::Random& rng() { return rng_; }
  long checks() const { return checks_; }
  double worst_l() const { return worst_l_; }
  double worst_m() const { return worst_m_; }
  void set_traffic(double gap, double stall) {
    gap_ = gap;
    stall_ = stall;
  }
  bool busy() const { return !in_flight_.empty(); }
  void start_offering() { offering_ = !pending_.empty(); }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_pra_chol> top_;
  tb::Random rng_;
  std::deque<InFlight> pending_;
  std::deque<InFlight> in_flight_;
  bool offering_ = false;
  bool first_after_reset_ = false;
  bool head_valid_ = false;
  bool ready_ = true;
  double gap_ = 0.3;
  double stall_ = 0.3;
  long cycle_ = 0;
  long progress_ = 0;
  long checks_ = 0;
  int flags_owed_ = 0;
  int mismatches_ = 0;
  int failed_cases_ = 0;
  bool keep_going_ = false;
  double worst_l_ = 0.0;
  double worst_m_ = 0.0;
  std::vector<long> latencies_;
  std::vector<long> output_cycles_;
};

// CASES
pra::Job random_job(tb::Random& rng, int n_layers, int n_rx) {
  pra::Job job;
  job.seq = static_cast<uint8_t>(rng.range(0, 15));
  job.n_rx = n_rx;
  job.n_layers = n_layers;
  for (int layer = 0; layer < pra::kMaxLayers; ++layer) job.qam[layer] = static_cast<pra::Qam>(rng.range(0, 3));
  job.k = rng.range(1, 64);
  job.segments = rng.range(1, 16);
  job.alpha = static_cast<uint16_t>(rng.range(1, 65535));
  job.gain = static_cast<uint16_t>(rng.range(1, 65535));
  job.group_size = rng.range(1, 16);
  job.mmse = rng.chance(0.5);
  job.fill = rng.chance(0.5) ? pra::Fill::kWorst : pra::Fill::kClamped;
  return job;
}

double column_power(const tb::Matrix& h) {
  double sum = 0.0;
  for (const auto& row : h) {
    for (const auto& x : row) sum += std::norm(x);
  }
  return sum / h[0].size();
}

Case random_case(tb::Random& rng, const std::string& name, int n_layers, int n_rx, double cond) {
  Case c;
  c.name = name;
  const tb::Matrix h = tb::channel(rng, n_rx, n_layers, cond, rng.uniform(0.05, 0.95));
  c.h = tb::to_cols(h);
  c.job = random_job(rng, n_layers, n_rx);
  c.job.downlink = rng.chance(0.15);
  if (c.job.downlink) c.job.mmse = true;
  c.job.n0 = tb::n0_raw(column_power(tb::to_matrix(c.h, n_rx)) * std::pow(10.0, -rng.uniform(0.0, 40.0) / 10.0));
  c.accuracy = cond <= 100.0;
  c.expect_rank = cond <= 100.0 ? 0 : -1;
  return c;
}

std::vector<Case> directed_cases(tb::Random& rng) {
  std::vector<Case> cases;

  // Greedy sorted-QR trap: layer a must be at depth 0
  for (double spread : {10.0, 3.0}) {
    tb::Matrix h(4, std::vector<tb::Cd>(3));
    h[0][0] = 1.0;
    h[1][1] = spread;
    h[1][2] = spread;
    h[2][2] = 1.0 / spread;
    for (auto& row : h) {
      for (auto& x : row) x *= 0.8 / spread;
    }
    Case c;
    c.name = "vblast trap, spread " + std::to_string(static_cast<int>(spread));
    c.h = tb::to_cols(h);
    c.job = random_job(rng, 3, 4);
    c.job.mmse = false;
    c.job.downlink = false;
    c.job.qam = {pra::Qam::k64, pra::Qam::k64, pra::Qam::k64};
    c.job.n0 = tb::n0_raw(1e-4);
    c.first_layer = 0;
    cases.push_back(c);
  }

  // Two identical columns, with and without loading
  for (int mmse = 0; mmse < 2; ++mmse) {
    for (int n : {2, 3, 4, 8}) {
      Case c = random_case(rng, "identical columns n=" + std::to_string(n) + " mmse=" + std::to_string(mmse), n, 16, 10.0);
      for (int ant = 0; ant < 16; ++ant) c.h[n - 1][ant] = c.h[0][ant];
      c.job.mmse = mmse;
      c.job.downlink = false;
      c.job.n0 = mmse ? tb::n0_raw(rng.uniform(1e-6, 0.1)) : c.job.n0;
      c.expect_rank = 1;
      c.accuracy = false;
      cases.push_back(c);
    }
  }

  // QPSK at norm 1 and 256-QAM at norm 0.02, orthogonal
  for (int n_rx : {2, 8, 64}) {
    for (int mmse = 0; mmse < 2; ++mmse) {
      tb::Matrix q = tb::orthonormal(rng, n_rx, 2);
      double peak = 0.0;
      for (auto& row : q) {
        row[1] *= 0.02;
        peak = std::max({peak, std::abs(row[0].real()), std::abs(row[0].imag())});
      }
      const double fit = std::min(1.0, 0.95 / peak);
      for (auto& row : q) {
        for (auto& x : row) x *= fit;
      }
      Case c;
      c.name = "QPSK and 256-QAM, norms 1 and 0.02, rx=" + std::to_string(n_rx) + " mmse=" + std::to_string(mmse);
      c.h = tb::to_cols(q);
      c.job = random_job(rng, 2, n_rx);
      c.job.downlink = false;
      c.job.mmse = mmse;
      c.job.qam = {pra::Qam::kQpsk, pra::Qam::k256};
      c.job.n0 = tb::n0_raw(1e-7);
      c.expect_rank = 0;
      c.accuracy = true;
      cases.push_back(c);
    }
  }

  // Scalar corners: no noise, no gain
  Case quiet = random_case(rng, "n0 of zero", 4, 64, 10.0);
  quiet.job.n0 = 0;
  quiet.job.mmse = false;
  quiet.job.downlink = false;
  cases.push_back(quiet);
  Case silent = random_case(rng, "gain of zero", 4, 64, 10.0);
  silent.job.gain = 0;
  cases.push_back(silent);
  return cases;
}

std::vector<Case> timing_cases(tb::Random& rng, int n_layers) {
  std::vector<Case> cases;
  for (int i = 0; i < 6; ++i) {
    Case c = random_case(rng, "timing " + std::to_string(n_layers) + " layers", n_layers, 64, 10.0);
    c.job.downlink = false;
    cases.push_back(c);
  }
  return cases;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);  // an assertion ends the run through gotFinish, so the case is printed
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint64_t seed = (seed_arg && *seed_arg) ? std::strtoull(seed_arg + 6, nullptr, 10) : 1;
  Bench bench(context.get(), seed);
  bench.set_keep_going(context->commandArgsPlusMatch("keep_going")[0] != 0);
  tb::Random& rng = bench.rng();

  // Build every case up front so the in-flight records can point at them
  std::vector<Case> timing4 = timing_cases(rng, 4);
  std::vector<Case> timing8 = timing_cases(rng, 8);
  std::vector<Case> directed = directed_cases(rng);
  std::vector<Case> random;
  for (int i = 0; i < 160; ++i) {
    const int n = rng.range(1, 8);
    const int n_rx = rng.chance(0.3) ? 64 : rng.range(n, 64);
    const double conds[] = {1.0, 3.0, 10.0, 30.0, 100.0};
    random.push_back(random_case(rng, "random " + std::to_string(i), n, n_rx, conds[rng.range(0, 4)]));
  }
  std::vector<Case> after_reset;
  for (int i = 0; i < 12; ++i) after_reset.push_back(random_case(rng, "reset " + std::to_string(i), rng.range(1, 8), 64, 30.0));

  // Reset, then cycle counts
  bench.reset(5);
  bench.measure(timing4, "4 layers, 64 antennas");
  bench.measure(timing8, "8 layers, 64 antennas");

  // Directed and random groups with backpressure
  bench.set_traffic(0.3, 0.3);
  for (const auto& c : directed) bench.offer(c);
  for (const auto& c : random) bench.offer(c);
  bench.start_offering();
  bench.run_until_drained();

  // Reset under traffic, with an input offered in the first cycle after reset
  for (int i = 0; i < 6; ++i) bench.offer(after_reset[i]);
  bench.start_offering();
  for (int i = 0; i < 2000 && !bench.busy(); ++i) bench.step();
  for (int i = 0, wait = bench.rng().range(5, 100); i < wait; ++i) bench.step();
  if (!bench.busy()) bench.fail("no group in flight for the reset");
  bench.reset(3);
  bench.set_traffic(0.0, 0.2);
  for (int i = 6; i < 12; ++i) bench.offer(after_reset[i]);
  bench.start_offering();
  bench.run_until_drained();

  std::printf("tb_pra_chol: worst error against double precision: L %.3g, M %.3g\n", bench.worst_l(), bench.worst_m());
  if (bench.failed_cases() > 0) bench.fail(std::to_string(bench.failed_cases()) + " cases differ from the model");
  std::printf("tb_pra_chol: PASS (%ld checks)\n", bench.checks());
  bench.top()->final();
  write_coverage(*context);
  return 0;
}
