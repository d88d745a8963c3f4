#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../coverage/coverage_write.h"
#include "../../wide_bits.h"
#include "../../../model/pra_group_model.h"
#include "../../../model/pra_precode_model.h"
#ifdef PRA_TB_REDUCED
#include "Vtb_pra_precode_reduced.h"
#else
#include "Vtb_pra_precode.h"
#endif
#include "verilated.h"

namespace {

#ifdef PRA_TB_REDUCED
using TbTop = Vtb_pra_precode_reduced;
constexpr int kBuildRx = 16;
#else
using TbTop = Vtb_pra_precode;
constexpr int kBuildRx = pra::kMaxRx;
#endif

constexpr int kLanes = 32;
constexpr int kMW = 32;
constexpr long kWatchdog = 20000;  // cycles without an output beat while work is owed

enum Kind { kChannel = 0, kSample = 1, kSymbol = 2, kClose = 3 };

uint32_t pack(const pra::Cplx16& value) {
  return static_cast<uint16_t>(value.re) | (static_cast<uint32_t>(static_cast<uint16_t>(value.im)) << 16);
}

struct Random {
  explicit Random(uint64_t seed) : engine(seed) {}
  std::mt19937_64 engine;
  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(engine); }
  double uniform(double low, double high) { return std::uniform_real_distribution<double>(low, high)(engine); }
  bool chance(double p) { return uniform(0.0, 1.0) < p; }
  double gauss() { return std::normal_distribution<double>(0.0, 1.0)(engine); }
  uint32_t word() { return static_cast<uint32_t>(engine()); }
};

// STIMULUS
struct Group {
  std::string name;
  pra::Job job;
  pra::ChannelCols h;  // [layer][antenna]
  pra::Symbols x;      // complete REs
  bool drop = false;
  int channel_beats = 0;  // sent before a cut in the channel part
  pra::PrecodeResult expect;
  pra::PrecodeReference reference;
};

struct Beat {
  int kind = kChannel;
  int col = 0;
  int re = 0;
  int block = 0;
  bool drop = false;
  int re_count = 0;
  std::array<uint32_t, kLanes> data{};
  const Group* group = nullptr;
};

struct OutBeat {
  std::array<uint32_t, kLanes> data{};
  bool last = false;
  bool re_end = false;
  const Group* group = nullptr;
  int re = 0;
  int block = 0;
};

struct PendingFact {
  const Group* group = nullptr;
  long ready_cycle = 0;
};

int16_t clip16(double value) {
  const double scaled = std::round(value * 32768.0);
  return static_cast<int16_t>(std::max(-32768.0, std::min(32767.0, scaled)));
}

Group make_group(Random& rng, const std::string& name, int n, int n_rx, int group_size, int complete, double amplitude,
                 double snr_db) {
  Group g;
  g.name = name;
  g.job.downlink = true;
  g.job.n_rx = n_rx;
  g.job.n_layers = n;
  g.job.group_size = group_size;
  g.job.mmse = rng.chance(0.5);
  const double column_power = amplitude * amplitude;
  g.job.n0 = static_cast<uint32_t>(std::min(4294967295.0, column_power * std::pow(10.0, -snr_db / 10.0) * 4294967296.0));
  g.h.assign(n, std::vector<pra::Cplx16>(n_rx));
  const double sigma = amplitude / std::sqrt(2.0 * n_rx);
  for (int layer = 0; layer < n; ++layer) {
    for (int ant = 0; ant < n_rx; ++ant) g.h[layer][ant] = {clip16(sigma * rng.gauss()), clip16(sigma * rng.gauss())};
  }
  for (int re = 0; re < complete; ++re) {
    std::array<pra::Cplx16, pra::kMaxLayers> symbols{};
    for (int layer = 0; layer < n; ++layer) {
      symbols[layer] = {static_cast<int16_t>(rng.range(-16384, 16384)), static_cast<int16_t>(rng.range(-16384, 16384))};
    }
    g.x.push_back(symbols);
  }
  return g;
}

// H = U diag(s) V^H with singular values spread evenly in dB over cond and
// ||H||_F^2 = n amplitude^2, from Gram-Schmidt on Gaussian matrices
Group make_conditioned(Random& rng, const std::string& name, int n, int n_rx, double cond, double snr_db) {
  using Cd = std::complex<double>;
  auto orthonormal = [&](int rows, int cols) {
    std::vector<std::vector<Cd>> q(cols, std::vector<Cd>(rows));
    for (int c = 0; c < cols; ++c) {
      for (int r = 0; r < rows; ++r) q[c][r] = Cd(rng.gauss(), rng.gauss());
      for (int p = 0; p < c; ++p) {
        Cd dot = 0.0;
        for (int r = 0; r < rows; ++r) dot += std::conj(q[p][r]) * q[c][r];
        for (int r = 0; r < rows; ++r) q[c][r] -= dot * q[p][r];
      }
      double norm = 0.0;
      for (int r = 0; r < rows; ++r) norm += std::norm(q[c][r]);
      for (int r = 0; r < rows; ++r) q[c][r] /= std::sqrt(norm);
    }
    return q;  // [column][row]
  };
  const auto u = orthonormal(n_rx, n);
  const auto v = orthonormal(n, n);
  std::vector<double> sigma(n);
  double power = 0.0;
  for (int i = 0; i < n; ++i) {
    sigma[i] = n == 1 ? 1.0 : std::pow(cond, -static_cast<double>(i) / (n - 1));
    power += sigma[i] * sigma[i];
  }
  const double amplitude = 0.9;
  for (auto& value : sigma) value *= amplitude * std::sqrt(n / power);
  Group g = make_group(rng, name, n, n_rx, 16, 16, amplitude, snr_db);
  for (int layer = 0; layer < n; ++layer) {
    for (int ant = 0; ant < n_rx; ++ant) {
      Cd tap = 0.0;
      for (int i = 0; i < n; ++i) tap += u[i][ant] * sigma[i] * std::conj(v[i][layer]);
      g.h[layer][ant] = {clip16(tap.real()), clip16(tap.imag())};
    }
  }
  return g;
}

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed) : context_(context), top_(new TbTop(context)), rng_(seed) {}

  Random& rng() { return rng_; }
  TbTop* top() { return top_.get(); }
  long checks() const { return checks_; }
  double worst_sqnr() const { return worst_sqnr_; }
  double worst_cond_sqnr() const { return worst_cond_sqnr_; }

  void fail(const std::string& text) {
    std::printf("tb_pra_precode: FAIL at cycle %ld: %s\n", cycle_, text.c_str());
    top_->final();
    std::exit(1);
  }

  void set_traffic(double gap, double stall) {
    gap_ = gap;
    stall_ = stall;
  }

  // Groups are finished here, because the beats and checks point at them
  void add(Group&& g) {
    g.expect = pra::precode_model(g.job, g.h, g.x);
    g.reference = pra::precode_reference(g.job, g.h, g.x);
    g.job.seq = static_cast<uint8_t>(next_seq_++ & 15);
    groups_.push_back(std::move(g));
    const Group& group = groups_.back();
    queue_beats(group);
  }

  // CLOCK
  void step() {
    drive();
    const bool beat_fire = top_->beat_valid_i && top_->beat_ready_o;
    const bool fact_fire = top_->fact_valid_i && top_->fact_ready_o;
    const bool dl_fire = top_->dl_valid_o && top_->dl_ready_i;
    if ((!top_->rst_ni || first_after_reset_) && (top_->beat_ready_o || top_->fact_ready_o)) {
      fail("input ready in reset or in the first cycle after it");
    }
    if (!top_->rst_ni && top_->dl_valid_o) fail("TVALID in reset");
    if (top_->event_other_o) fail("event_o has a field other than re_precoded set");
    if (top_->rst_ni && !first_after_reset_ && top_->fact_valid_i && !top_->fact_ready_o) {
      fail("factor of a closed group refused");
    }
    if (top_->rst_ni) {
      if (dl_fire) check_beat();
      if (top_->re_precoded_o != (dl_fire && last_re_end_)) fail("re_precoded does not match the last beat of an RE");
    }

    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    if (context_->gotFinish()) fail("simulation stopped by an assertion");
    ++cycle_;
    first_after_reset_ = false;

    if (beat_fire) accept_beat();
    if (fact_fire) {
      facts_.pop_front();
      fact_cycles_.push_back(cycle_);
    }
    if (top_->rst_ni) {
      // A beat once offered stays offered until it is taken
      offer_beat_ = !beats_.empty() && ((offer_beat_ && !beat_fire) || !rng_.chance(gap_));
      dl_ready_ = !rng_.chance(stall_);
    }
    if (expected_.empty() || dl_fire) progress_ = cycle_;
    if (cycle_ - progress_ > kWatchdog) fail("watchdog: no output beat for " + std::to_string(kWatchdog) + " cycles");
  }

  void reset(int cycles) {
    // Make a falling edge, because the design starts from random state
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    beats_.clear();
    facts_.clear();
    expected_.clear();
    offer_beat_ = false;
    for (int i = 0; i < cycles; ++i) step();
    top_->rst_ni = 1;
    first_after_reset_ = true;
    progress_ = cycle_;
  }

  void set_fact_delay(bool on) { fact_delay_ = on; }

  // Factor handshakes of the last run, back to back once the stores are full
  double fact_interval(size_t skip) const {
    if (fact_cycles_.size() < skip + 2) return 0.0;
    return static_cast<double>(fact_cycles_.back() - fact_cycles_[skip]) / static_cast<double>(fact_cycles_.size() - 1 - skip);
  }

  void clear_fact_cycles() { fact_cycles_.clear(); }

  bool busy() const { return !beats_.empty() || !facts_.empty() || !expected_.empty(); }

  void run_until_drained() {
    while (busy()) step();
    for (int i = 0; i < 50; ++i) step();
  }

 private:
  void drive() {
    top_->beat_valid_i = offer_beat_ && !beats_.empty();
    if (!beats_.empty()) load_beat(beats_.front());
    const bool fact_ok = !facts_.empty() && facts_.front().ready_cycle <= cycle_;
    top_->fact_valid_i = fact_ok && top_->rst_ni;
    if (!facts_.empty()) load_fact(*facts_.front().group);
    top_->dl_ready_i = dl_ready_;
    top_->clk_i = 0;
    top_->eval();
  }

  void load_beat(const Beat& beat) {
    const pra::Job& job = beat.group->job;
    top_->beat_seq_i = job.seq;
    top_->beat_n_rx_i = job.n_rx;
    top_->beat_n_layers_i = job.n_layers;
    top_->beat_kind_i = beat.kind;
    top_->beat_col_i = beat.col;
    top_->beat_re_i = beat.re;
    top_->beat_block_i = beat.block;
    top_->beat_drop_i = beat.drop;
    top_->beat_re_count_i = beat.re_count;
    for (int lane = 0; lane < kLanes; ++lane) top_->beat_data_i[lane] = beat.data[lane];
  }

  void load_fact(const Group& g) {
    top_->fact_seq_i = g.job.seq;
    top_->fact_n_layers_i = g.job.n_layers;
    top_->fact_exp_i = g.expect.ctx.exp & 63;
    uint32_t* m = &top_->fact_m_i[0];
    for (int row = 0; row < pra::kMaxLayers; ++row) {
      for (int col = 0; col < pra::kMaxLayers; ++col) {
        const int lsb = (row * pra::kMaxLayers + col) * 2 * kMW;
        tb::put_bits(m, lsb, kMW, static_cast<uint64_t>(g.expect.ctx.m[row][col].re));
        tb::put_bits(m, lsb + kMW, kMW, static_cast<uint64_t>(g.expect.ctx.m[row][col].im));
      }
    }
  }

  void queue_beats(const Group& g) {
    const int n = g.job.n_layers;
    const int blocks = (g.job.n_rx + kLanes - 1) / kLanes;
    int sent = 0;
    for (int col = 0; col < n; ++col) {
      for (int block = 0; block < blocks; ++block) {
        if (g.drop && sent == g.channel_beats) break;
        Beat beat;
        beat.group = &g;
        beat.kind = kChannel;
        beat.col = col;
        beat.block = block;
        for (int lane = 0; lane < kLanes; ++lane) {
          const int ant = block * kLanes + lane;
          beat.data[lane] = ant < g.job.n_rx ? pack(g.h[col][ant]) : rng_.word();
        }
        beats_.push_back(beat);
        ++sent;
      }
    }
    if (!g.drop) {
      for (int re = 0; re < static_cast<int>(g.x.size()); ++re) {
        Beat beat;
        beat.group = &g;
        beat.kind = kSymbol;
        beat.re = re;
        for (int lane = 0; lane < kLanes; ++lane) beat.data[lane] = lane < n ? pack(g.x[re][lane]) : rng_.word();
        beats_.push_back(beat);
      }
    }
    Beat close;
    close.group = &g;
    close.kind = kClose;
    close.drop = g.drop;
    close.re_count = g.drop ? 0 : static_cast<int>(g.x.size());
    beats_.push_back(close);
  }

  void accept_beat() {
    const Beat beat = beats_.front();
    beats_.pop_front();
    if (beat.kind != kClose || beat.drop) return;

    // The factorization follows the close beat after the Gram unit
    const Group& g = *beat.group;
    facts_.push_back({&g, cycle_ + (fact_delay_ ? rng_.range(20, 220) : 0)});
    const int blocks = (g.job.n_rx + kLanes - 1) / kLanes;
    const int res = static_cast<int>(g.expect.out.size());
    for (int re = 0; re < res; ++re) {
      for (int block = 0; block < blocks; ++block) {
        OutBeat out;
        out.group = &g;
        out.re = re;
        out.block = block;
        for (int lane = 0; lane < kLanes; ++lane) {
          const int ant = block * kLanes + lane;
          out.data[lane] = ant < pra::kMaxRx ? pack(g.expect.out[re][ant]) : 0;
        }
        out.re_end = block == blocks - 1;
        out.last = out.re_end && re == res - 1;
        expected_.push_back(out);
      }
    }
    measure_sqnr(g);
  }

  void check_beat() {
    if (expected_.empty()) fail("unexpected output beat");
    const OutBeat& want = expected_.front();
    for (int lane = 0; lane < kLanes; ++lane) {
      const uint32_t seen = top_->dl_data_o[lane];
      if (seen != want.data[lane]) {
        std::printf("tb_pra_precode: group '%s' (%d layers, %d antennas, exp %d) RE %d antenna %d: expected %08x seen %08x\n",
                    want.group->name.c_str(), want.group->job.n_layers, want.group->job.n_rx, want.group->expect.ctx.exp,
                    want.re, want.block * kLanes + lane, want.data[lane], seen);
        fail("output sample differs from the model");
      }
    }
    if (static_cast<bool>(top_->dl_last_o) != want.last) fail("TLAST differs in group '" + want.group->name + "'");
    last_re_end_ = want.re_end;
    expected_.pop_front();
    ++checks_;
  }

  // Only the well-conditioned, well-loaded groups count toward the SQNR figure
  void measure_sqnr(const Group& g) {
    if (g.name.rfind("sqnr", 0) != 0) return;
    double signal = 0.0;
    double noise = 0.0;
    for (size_t re = 0; re < g.expect.out.size(); ++re) {
      for (int ant = 0; ant < g.job.n_rx; ++ant) {
        const std::complex<double> seen(g.expect.out[re][ant].re / 32768.0, g.expect.out[re][ant].im / 32768.0);
        signal += std::norm(g.reference.out[re][ant]);
        noise += std::norm(seen - g.reference.out[re][ant]);
      }
    }
    const double sqnr = 10.0 * std::log10(signal / std::max(noise, 1e-30));
    worst_sqnr_ = std::min(worst_sqnr_, sqnr);
    if (g.name.find("condition 100") != std::string::npos) worst_cond_sqnr_ = std::min(worst_cond_sqnr_, sqnr);
  }

  VerilatedContext* context_;
  std::unique_ptr<TbTop> top_;
  Random rng_;
  std::deque<Group> groups_;
  std::deque<Beat> beats_;
  std::deque<PendingFact> facts_;
  std::deque<OutBeat> expected_;
  long cycle_ = 0;
  long progress_ = 0;
  long checks_ = 0;
  int next_seq_ = 0;
  double gap_ = 0.0;
  double stall_ = 0.0;
  bool offer_beat_ = false;
  bool dl_ready_ = true;
  bool first_after_reset_ = false;
  bool last_re_end_ = false;
  bool fact_delay_ = true;
  std::vector<long> fact_cycles_;
  double worst_sqnr_ = 1e9;
  double worst_cond_sqnr_ = 1e9;
};

void add_random(Bench& bench, const std::string& name) {
  Random& rng = bench.rng();
  const int n = rng.range(1, 8);
  const int n_rx = rng.chance(0.3) ? kBuildRx : rng.range(n, kBuildRx);
  const int size = rng.range(1, 16);
  const int complete = rng.chance(0.15) ? rng.range(1, size) : size;
  Group g = make_group(rng, name, n, n_rx, size, complete, rng.uniform(0.1, 1.0), rng.uniform(-10.0, 40.0));
  if (rng.chance(0.1)) {
    const int blocks = (n_rx + kLanes - 1) / kLanes;
    g.drop = true;
    g.channel_beats = rng.range(1, n * blocks);
    g.x.clear();
  }
  bench.add(std::move(g));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);  // an assertion ends the run through gotFinish, so the case is printed
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint64_t seed = (seed_arg && *seed_arg) ? std::strtoull(seed_arg + 6, nullptr, 10) : 1;
  Bench bench(context.get(), seed);
  Random& rng = bench.rng();

  bench.reset(5);

  // Directed shapes at full rate
  bench.set_traffic(0.0, 0.0);
  {
    Group one = make_group(rng, "one layer [1, j]", 1, 2, 4, 4, 1.0, 30.0);
    one.h[0][0] = {16384, 0};
    one.h[0][1] = {0, 16384};
    bench.add(std::move(one));
  }
  const std::string all_rx = std::to_string(kBuildRx) + " antennas";
  bench.add(make_group(rng, "sqnr 8 layers " + all_rx, 8, kBuildRx, 16, 16, 1.0, 30.0));
  for (int i = 0; i < 6; ++i) {
    bench.add(make_conditioned(rng, "sqnr condition 100, 8 layers", 8, kBuildRx, 100.0, 60.0));
    bench.add(make_conditioned(rng, "sqnr condition 100, 4 layers", 4, kBuildRx, 100.0, 60.0));
  }
  bench.add(make_group(rng, "sqnr 4 layers " + all_rx, 4, kBuildRx, 16, 16, 1.0, 30.0));
  bench.add(make_group(rng, "sqnr 4 layers 16 antennas", 4, 16, 8, 8, 1.0, 30.0));
  if (kBuildRx > 32) {
    bench.add(make_group(rng, "32 antennas", 3, 32, 5, 5, 0.5, 20.0));
    bench.add(make_group(rng, "33 antennas", 3, 33, 5, 5, 0.5, 20.0));
  }
  bench.add(make_group(rng, "one layer " + all_rx, 1, kBuildRx, 16, 16, 0.7, 10.0));
  {
    Group zero = make_group(rng, "zero channel", 2, kBuildRx, 3, 3, 1.0, 20.0);
    for (auto& column : zero.h) {
      for (auto& tap : column) tap = {0, 0};
    }
    bench.add(std::move(zero));
  }
  {
    Group cut = make_group(rng, "cut in the channel", 4, kBuildRx, 8, 0, 1.0, 20.0);
    cut.drop = true;
    cut.channel_beats = std::min(5, 4 * ((kBuildRx + kLanes - 1) / kLanes) - 1);
    bench.add(std::move(cut));
  }
  bench.add(make_group(rng, "cut in the symbols", 4, kBuildRx, 8, 3, 1.0, 20.0));
  bench.run_until_drained();

  // Forming rate with the factors ready at once and one RE per group
  bench.set_fact_delay(false);
  for (int layers : {1, 4, 8}) {
    bench.clear_fact_cycles();
    for (int i = 0; i < 8; ++i) bench.add(make_group(rng, "rate", layers, kBuildRx, 1, 1, 1.0, 20.0));
    bench.run_until_drained();
    std::printf("tb_pra_precode: %d layers, %d antennas: one factor every %.1f cycles\n", layers, kBuildRx,
                bench.fact_interval(2));
  }
  bench.set_fact_delay(true);

  // Random groups with gaps and backpressure
  bench.set_traffic(0.2, 0.3);
  for (int i = 0; i < 150; ++i) add_random(bench, "random " + std::to_string(i));
  bench.run_until_drained();

  // Full backpressure bursts
  bench.set_traffic(0.0, 0.8);
  for (int i = 0; i < 20; ++i) add_random(bench, "stalled " + std::to_string(i));
  bench.run_until_drained();

  // Reset under traffic, then fresh groups from the first cycle after it
  bench.set_traffic(0.0, 0.3);
  for (int i = 0; i < 6; ++i) add_random(bench, "before reset " + std::to_string(i));
  for (int i = 0, wait = rng.range(100, 400); i < wait; ++i) bench.step();
  if (!bench.busy()) bench.fail("nothing in flight for the reset");
  bench.reset(3);
  for (int i = 0; i < 10; ++i) add_random(bench, "after reset " + std::to_string(i));
  bench.run_until_drained();

  std::printf("tb_pra_precode: worst SQNR against double precision: %.1f dB on all sqnr groups, %.1f dB at condition 100\n",
              bench.worst_sqnr(), bench.worst_cond_sqnr());
  std::printf("tb_pra_precode: PASS (%ld beats checked)\n", bench.checks());
  bench.top()->final();
  write_coverage(*context);
  return 0;
}
