#include "stimulus.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>

#include "pra_qam.h"

namespace top {

namespace {

// Fixed cycles of one attempt and of the LLR unit
constexpr long kAttemptFixed = 128;
constexpr long kLlrFixed = 64;
constexpr long kDealerSlots = 24;  // survivor slots of the eight PS blocks

// Admission limits of an engine
constexpr long kStageVectors = 11;
constexpr long kLoopVectors = 7;

using Complex = std::complex<double>;

constexpr int kSlowGroups = 5;
constexpr int kSlowRes = 5;
constexpr int kSlowPause = 600;

int16_t quantize(double value) {
  const long raw = std::lround(value * 32768.0);
  return static_cast<int16_t>(std::clamp(raw, -32768L, 32767L));
}

uint32_t pack_lane(const pra::Cplx16& sample) {
  return static_cast<uint16_t>(sample.re) | (static_cast<uint32_t>(static_cast<uint16_t>(sample.im)) << 16);
}

// Orthonormal columns by modified Gram-Schmidt, [column][row]
std::vector<std::vector<Complex>> orthonormal(int rows, int columns, std::normal_distribution<double>& normal,
                                              std::mt19937_64& rng) {
  std::vector<std::vector<Complex>> basis(columns, std::vector<Complex>(rows));
  for (int column = 0; column < columns; ++column) {
    auto& v = basis[column];
    for (auto& entry : v) entry = Complex(normal(rng), normal(rng));
    for (int previous = 0; previous < column; ++previous) {
      Complex dot = 0.0;
      for (int row = 0; row < rows; ++row) dot += std::conj(basis[previous][row]) * v[row];
      for (int row = 0; row < rows; ++row) v[row] -= dot * basis[previous][row];
    }
    double norm = 0.0;
    for (const auto& entry : v) norm += std::norm(entry);
    for (auto& entry : v) entry /= std::sqrt(norm);
  }
  return basis;
}

// H = U S V^H with singular values spread log-evenly over the condition
// number and sum of squares n, so that a column has unit norm on average
std::vector<std::vector<Complex>> conditioned_channel(int rx, int layers, double cond,
                                                      std::normal_distribution<double>& normal,
                                                      std::mt19937_64& rng) {
  const auto u = orthonormal(rx, layers, normal, rng);
  const auto v = orthonormal(layers, layers, normal, rng);
  std::vector<double> singular(layers, 1.0);
  double energy = 0.0;
  for (int k = 0; k < layers; ++k) {
    if (layers > 1) singular[k] = std::pow(cond, -static_cast<double>(k) / (layers - 1));
    energy += singular[k] * singular[k];
  }
  for (double& value : singular) value *= std::sqrt(layers / energy);

  std::vector<std::vector<Complex>> h(layers, std::vector<Complex>(rx));
  for (int layer = 0; layer < layers; ++layer) {
    for (int antenna = 0; antenna < rx; ++antenna) {
      for (int k = 0; k < layers; ++k) h[layer][antenna] += u[k][antenna] * singular[k] * std::conj(v[k][layer]);
    }
  }
  return h;
}

}  // namespace

int stage_of_depth(int depth, int layers) {
  const int entry = layers <= 4 ? 4 - layers : 8 - layers;
  return (entry + depth) % 4;
}

long vector_time(const GroupPlan& plan, int re, bool& extra) {
  const pra::Job& job = plan.job;
  const pra::DetectResult& result = plan.detected[re];
  long total = job.k + kLlrFixed;
  extra = false;
  for (int depth = 0; depth < job.n_layers; ++depth) {
    const pra::StageStats& stage = result.stages[depth];
    const long attempts = 1 + stage.retries + stage.fallbacks;
    const long rings = static_cast<long>(pra::qam_rings(job.qam[plan.group.ctx.perm[depth]]).size());
    extra = extra || attempts > 1;
    total += attempts * (job.k + job.segments + kAttemptFixed) + 2L * stage.examined +
             (stage.fetched + attempts) * (rings + 2);
  }
  return total;
}

PassTimes pass_times(const GroupPlan& plan, int re) {
  const pra::Job& job = plan.job;
  const pra::DetectResult& result = plan.detected[re];
  PassTimes times;
  times.llr = job.k + kLlrFixed;
  for (int depth = 0; depth < job.n_layers; ++depth) {
    const pra::StageStats& stage = result.stages[depth];
    const long rings = static_cast<long>(pra::qam_rings(job.qam[plan.group.ctx.perm[depth]]).size());
    long pass = 0;
    for (int attempt = 0; attempt < stage.attempts; ++attempt) {
      long busiest = 0;
      for (const pra::BlockLoad& block : stage.load[attempt]) {
        busiest = std::max(busiest, 2L * block.examined + (block.survivors + 1L) * (rings + 2));
      }
      // Past 24 survivors the dealer can wait on a block whose slots are full
      const long rounds = std::max(1L, (stage.attempt_fetched[attempt] + kDealerSlots - 1) / kDealerSlots);
      pass += job.k + job.segments + kAttemptFixed + rounds * busiest;
    }
    times.passes.push_back(pass);
  }
  return times;
}

// While no record is written the stages only fill, so at most 11 vectors (7
// once one of more than four layers is among them) share the engine's work
long engine_quiet_cycles(const std::vector<GroupPlan>& plans) {
  long quiet = 0;
  for (const GroupPlan& plan : plans) {
    for (size_t re = 0; re < plan.detected.size(); ++re) {
      bool extra = false;
      const long time = vector_time(plan, static_cast<int>(re), extra);
      quiet = std::max(quiet, time * (plan.job.n_layers > 4 ? kLoopVectors : kStageVectors));
    }
  }
  return quiet;
}

Stimulus::Stimulus(const Options& options) : options_(options) {
  input_scale_ = 0.5 * std::min(1.0, std::sqrt(static_cast<double>(options.rx) / (16.0 * options.layers)));
  const double n0 = std::pow(10.0, -options.esn0 / 10.0);
  n0_raw_ = static_cast<uint32_t>(
      std::clamp(std::round(n0 * input_scale_ * input_scale_ * 4294967296.0), 1.0, 4294967295.0));
  alpha_raw_ = static_cast<uint16_t>(std::clamp(std::lround(options.alpha * 256.0), 1L, 65535L));

  // Downlink symbols are scaled for an output RMS of about 1/8 of full scale
  dl_scale_ = 0.5 * std::min(1.0, std::sqrt(static_cast<double>(options.tx) / (16.0 * options.layers)));
  dl_n0_raw_ = static_cast<uint32_t>(
      std::clamp(std::round(n0 * dl_scale_ * dl_scale_ * 4294967296.0), 1.0, 4294967295.0));
  symbol_scale_ = std::min(0.5, 0.125 * std::sqrt(static_cast<double>(options.tx) / options.layers));
  if (options.symbol_scale > 0.0) symbol_scale_ = options.symbol_scale;

  std::mt19937_64 rng(options.seed * 0x9e3779b97f4a7c15ull + 1);
  const int groups = static_cast<int>((options.vectors + options.group - 1) / options.group);
  const bool split = options.reset_mid || options.two_batches;
  const int phases = split ? 2 : 1;

  for (int phase = 0; phase < phases; ++phase) {
    const int count = (phase == 0 && split) ? std::max(2, groups / 2) : groups;
    const size_t first = plans_.size();
    int pushes = 0;

    // GROUPS OF THE PHASE
    for (int index = 0; index < count; ++index) {
      GroupPlan plan;
      plan.index = static_cast<int>(plans_.size());
      plan.phase = phase;
      plan.job.seq = static_cast<uint8_t>(pushes % 16);
      plan.wait_pushes = pushes + 1;
      ++pushes;
      if (options.dl || (options.mix && index % 2 == 1)) {
        make_downlink_group(plan, rng);
      } else {
        make_group(plan, rng);
      }
      plan.slow = options.slow_group && index < kSlowGroups;
      plan.rank_case = options.rank_deficient && plan.job.n_layers >= 2 && index % 3 == 1;
      if (plan.rank_case) plan.h[1] = plan.h[0];
      plans_.push_back(std::move(plan));
    }

    // FRAMING CASES
    // Cases sit on every third group from the second on, and the last two
    // groups always stay good so that recovery is seen.
    if (!options.scenarios.empty()) {
      int which = 0;
      for (int index = 1; index + 2 < count; index += 3) {
        plans_[first + index].scenario = options.scenarios[which % options.scenarios.size()];
        ++which;
      }
      if (which == 0) {
        std::fprintf(stderr, "pra_sim: too few groups for the framing cases (need at least 4)\n");
        std::exit(2);
      }
    }

    // Stale groups repeat a cut group after three more jobs are queued
    for (size_t index = first; index < plans_.size(); ++index) {
      if (plans_[index].scenario != Scenario::kStaleGroup) continue;
      GroupPlan resend = plans_[index];
      resend.push = false;
      resend.resend = true;
      resend.scenario = Scenario::kNone;
      resend.wait_pushes = std::min(plans_[index].wait_pushes + 3, pushes);
      plans_.insert(plans_.begin() + static_cast<long>(index) + 1, std::move(resend));
      ++index;
    }
  }

  for (size_t index = 0; index < plans_.size(); ++index) {
    plans_[index].index = static_cast<int>(index);
    frame(plans_[index], rng);
    run_model(plans_[index]);
  }
}

void Stimulus::make_group(GroupPlan& plan, std::mt19937_64& rng) {
  std::normal_distribution<double> normal(0.0, 1.0);
  const size_t pick = static_cast<size_t>(plan.index);
  const int layers = options_.layer_list[pick % options_.layer_list.size()];
  const int rx = options_.rx;
  const std::vector<pra::Qam>& set = options_.qam_sets[plan.index % options_.qam_sets.size()];

  pra::Job& job = plan.job;
  job.n_rx = rx;
  job.n_layers = layers;
  for (int layer = 0; layer < pra::kMaxLayers; ++layer) job.qam[layer] = set[std::min<size_t>(layer, set.size() - 1)];
  job.k = options_.k_list[pick % options_.k_list.size()];
  job.segments = options_.segment_list[pick % options_.segment_list.size()];
  const double alpha = options_.alpha_list[pick % options_.alpha_list.size()];
  job.alpha = static_cast<uint16_t>(std::clamp(std::lround(alpha * 256.0), 1L, 65535L));
  job.n0 = n0_raw_;
  job.gain = static_cast<uint16_t>(std::clamp(std::lround(options_.gain * 4096.0), 1L, 65535L));
  job.group_size = options_.group;
  job.mmse = options_.mmse;
  job.fill = options_.fill;

  // Channel, entries CN(0, 1/N_r)
  const double h_sigma = std::sqrt(0.5 / rx);
  std::vector<std::vector<Complex>> h(layers, std::vector<Complex>(rx));
  for (auto& column : h) {
    for (auto& tap : column) tap = Complex(normal(rng), normal(rng)) * h_sigma;
  }
  plan.h.assign(layers, std::vector<pra::Cplx16>(rx));
  for (int layer = 0; layer < layers; ++layer) {
    for (int antenna = 0; antenna < rx; ++antenna) {
      plan.h[layer][antenna] = {quantize(h[layer][antenna].real() * input_scale_),
                                quantize(h[layer][antenna].imag() * input_scale_)};
    }
  }

  // Unit-energy symbols and noise of variance N0
  const double n0 = std::pow(10.0, -options_.esn0 / 10.0);
  const double noise_sigma = options_.noise_free ? 0.0 : std::sqrt(0.5 * n0);
  plan.sent.assign(options_.group, {});
  plan.y.assign(options_.group, std::vector<pra::Cplx16>(rx));
  for (int re = 0; re < options_.group; ++re) {
    std::vector<Complex> x(layers);
    for (int layer = 0; layer < layers; ++layer) {
      const pra::Qam qam = job.qam[layer];
      const uint32_t word = static_cast<uint32_t>(rng() & ((1u << pra::qam_bits(qam)) - 1));
      for (int bit = 0; bit < pra::qam_bits(qam); ++bit) plan.sent[re].push_back((word >> bit) & 1);
      const pra::Point symbol = pra::qam_map(qam, word);
      x[layer] = Complex(symbol.i, symbol.q) * pra::qam_scale(qam);
    }
    for (int antenna = 0; antenna < rx; ++antenna) {
      Complex sum(normal(rng) * noise_sigma, normal(rng) * noise_sigma);
      for (int layer = 0; layer < layers; ++layer) sum += h[layer][antenna] * x[layer];
      plan.y[re][antenna] = {quantize(sum.real() * input_scale_), quantize(sum.imag() * input_scale_)};
    }
  }
}

void Stimulus::make_downlink_group(GroupPlan& plan, std::mt19937_64& rng) {
  std::normal_distribution<double> normal(0.0, 1.0);
  const int layers = options_.layers;
  const int tx = options_.tx;
  const std::vector<pra::Qam>& set = options_.qam_sets[plan.index % options_.qam_sets.size()];

  // Search fields must pass the push check even though the precoder ignores them
  pra::Job& job = plan.job;
  job.downlink = true;
  job.n_rx = tx;
  job.n_layers = layers;
  for (int layer = 0; layer < pra::kMaxLayers; ++layer) job.qam[layer] = set[std::min<size_t>(layer, set.size() - 1)];
  job.k = options_.k;
  job.segments = options_.segments;
  job.alpha = alpha_raw_;
  job.n0 = dl_n0_raw_;
  job.gain = static_cast<uint16_t>(std::clamp(std::lround(options_.gain * 4096.0), 1L, 65535L));
  job.group_size = options_.group;
  job.mmse = options_.mmse;
  job.fill = options_.fill;

  std::vector<std::vector<Complex>> h;
  if (options_.example_channel) {
    h = {{Complex(0.5, 0.0), Complex(0.0, 0.5)}};
  } else if (options_.cond > 0.0) {
    h = conditioned_channel(tx, layers, options_.cond, normal, rng);
  } else {
    const double h_sigma = std::sqrt(0.5 / tx);
    h.assign(layers, std::vector<Complex>(tx));
    for (auto& column : h) {
      for (auto& tap : column) tap = Complex(normal(rng), normal(rng)) * h_sigma;
    }
  }
  plan.h.assign(layers, std::vector<pra::Cplx16>(tx));
  for (int layer = 0; layer < layers; ++layer) {
    for (int antenna = 0; antenna < tx; ++antenna) {
      plan.h[layer][antenna] = {quantize(h[layer][antenna].real() * dl_scale_),
                                quantize(h[layer][antenna].imag() * dl_scale_)};
    }
  }

  // Unit symbols put 1/2 on one layer per RE, in turn
  plan.x.assign(options_.group, {});
  for (int re = 0; re < options_.group; ++re) {
    for (int layer = 0; layer < layers; ++layer) {
      if (options_.unit_symbols) {
        plan.x[re][layer] = {static_cast<int16_t>(layer == re % layers ? 16384 : 0), 0};
        continue;
      }
      const pra::Qam qam = job.qam[layer];
      const uint32_t word = static_cast<uint32_t>(rng() & ((1u << pra::qam_bits(qam)) - 1));
      const pra::Point symbol = pra::qam_map(qam, word);
      const double scale = pra::qam_scale(qam) * symbol_scale_;
      plan.x[re][layer] = {quantize(symbol.i * scale), quantize(symbol.q * scale)};
    }
  }
}

void Stimulus::frame(GroupPlan& plan, std::mt19937_64& rng) {
  const int n_rx = plan.job.n_rx;
  const int blocks = (n_rx + kLanes - 1) / kLanes;
  const int re_beats = plan.job.downlink ? 1 : blocks;
  const int channel_beats = plan.job.n_layers * blocks;
  const int total = channel_beats + options_.group * re_beats;

  // Lanes at or above n_rx, or n_layers for symbols, carry junk that the block must ignore
  auto beat_of = [&](const std::vector<pra::Cplx16>& samples, int block) {
    RxBeat beat;
    for (int lane = 0; lane < kLanes; ++lane) {
      const int antenna = block * kLanes + lane;
      beat.lanes[lane] = antenna < n_rx ? pack_lane(samples[antenna]) : static_cast<uint32_t>(rng());
    }
    return beat;
  };

  std::vector<RxBeat> beats;
  for (int layer = 0; layer < plan.job.n_layers; ++layer) {
    for (int block = 0; block < blocks; ++block) beats.push_back(beat_of(plan.h[layer], block));
  }
  for (int re = 0; re < options_.group; ++re) {
    if (plan.job.downlink) {
      RxBeat beat;
      for (int lane = 0; lane < kLanes; ++lane) {
        beat.lanes[lane] = lane < plan.job.n_layers ? pack_lane(plan.x[re][lane]) : static_cast<uint32_t>(rng());
      }
      beats.push_back(beat);
      continue;
    }
    for (int block = 0; block < blocks; ++block) beats.push_back(beat_of(plan.y[re], block));
  }
  beats.front().start = true;
  beats.front().seq = plan.job.seq;
  beats.back().last = true;
  plan.re_count = options_.group;
  plan.framing_errors = 0;

  if (plan.resend) {
    // Discarded whole: no queued job matches its number
    plan.re_count = 0;
    plan.framing_errors = 1;
  } else if (plan.slow) {
    // Channel and five REs, a long pause, then an early TLAST inside RE 5
    const int cut = channel_beats + kSlowRes * re_beats;
    beats.resize(cut + 1);
    beats[cut].pause = kSlowPause;
    beats[cut].last = true;
    plan.re_count = (cut - channel_beats + 1) / re_beats;
    plan.framing_errors = 1;
  } else {
    switch (plan.scenario) {
      case Scenario::kNone:
        break;
      case Scenario::kDropTlast:
        beats.back().last = false;
        plan.framing_errors = 1;
        break;
      case Scenario::kTlastChannel: {
        const int cut = static_cast<int>(rng() % channel_beats);
        beats[cut].last = true;
        plan.re_count = 0;
        plan.framing_errors = 2;  // the cut, then the stray beats behind it
        break;
      }
      case Scenario::kTlastSample: {
        const int cut = channel_beats + static_cast<int>(rng() % (total - channel_beats - 1));
        beats[cut].last = true;
        plan.re_count = (cut - channel_beats + 1) / re_beats;
        plan.framing_errors = 2;
        break;
      }
      case Scenario::kSeqGap:
        beats.clear();
        plan.re_count = 0;
        plan.framing_errors = 1;  // reported when the next group skips the job
        break;
      case Scenario::kStaleGroup: {
        const int cut = static_cast<int>(rng() % channel_beats);
        beats.resize(cut + 1);
        beats[cut].last = true;
        plan.re_count = 0;
        plan.framing_errors = 1;
        break;
      }
    }
  }
  plan.beats = std::move(beats);
}

void Stimulus::run_model(GroupPlan& plan) {
  if (plan.re_count == 0) return;
  if (plan.job.downlink) {
    const pra::Symbols complete(plan.x.begin(), plan.x.begin() + plan.re_count);
    plan.precoded = pra::precode_model(plan.job, plan.h, complete);
    plan.reference = pra::precode_reference(plan.job, plan.h, complete);
    return;
  }
  pra::Samples complete(plan.y.begin(), plan.y.begin() + plan.re_count);
  pra::Job job = plan.job;
  plan.group = pra::group_model(job, plan.h, complete);
  if (!plan.group.loaded || static_cast<int>(plan.group.vectors.size()) != plan.re_count) {
    std::fprintf(stderr, "pra_sim: group model loaded %d vectors of group %d, expected %d\n",
                 static_cast<int>(plan.group.vectors.size()), plan.index, plan.re_count);
    std::exit(1);
  }
  for (const pra::Vector& vector : plan.group.vectors) plan.detected.push_back(pra::detect(plan.group.ctx, vector));
}

std::vector<ExpectedRecord> Stimulus::expected(int phase) const {
  std::vector<ExpectedRecord> records;
  for (const GroupPlan& plan : plans_) {
    if (plan.phase != phase || plan.job.downlink) continue;
    for (int re = 0; re < plan.re_count; ++re) {
      ExpectedRecord record;
      record.group = plan.index;
      record.re = re;
      record.last = re == plan.re_count - 1;
      record.llr = plan.detected[re].llr.record.llr;
      record.sent = plan.sent[re];
      record.model = plan.detected[re].llr.hard_bits;
      records.push_back(std::move(record));
    }
  }
  return records;
}

std::vector<ExpectedDl> Stimulus::expected_dl(int phase) const {
  std::vector<ExpectedDl> records;
  for (const GroupPlan& plan : plans_) {
    if (plan.phase != phase || !plan.job.downlink) continue;
    for (int re = 0; re < plan.re_count; ++re) {
      ExpectedDl record;
      record.group = plan.index;
      record.re = re;
      record.n_rx = plan.job.n_rx;
      record.last = re == plan.re_count - 1;
      record.samples = plan.precoded.out[re];
      record.reference = plan.reference.out[re];
      records.push_back(std::move(record));
    }
  }
  return records;
}

void add_totals(StatTotals& totals, const GroupPlan& plan, int res) {
  if (res == 0) return;
  if (plan.job.downlink) {
    totals.rank_deficient += plan.precoded.ctx.rank_deficient;
    totals.precoded += res;
    return;
  }
  totals.rank_deficient += plan.group.ctx.rank_deficient;
  for (int re = 0; re < res; ++re) {
    const pra::DetectResult& result = plan.detected[re];
    ++totals.vectors;
    for (int depth = 0; depth < plan.job.n_layers; ++depth) {
      const pra::StageStats& stage = result.stages[depth];
      const int index = stage_of_depth(depth, plan.job.n_layers);
      totals.survivors[index] += stage.fetched;
      totals.examined[index] += stage.examined;
      totals.retries += stage.retries;
      totals.fallbacks += stage.fallbacks;
      totals.dropped += stage.dropped;
    }
  }
}

StatTotals Stimulus::model_totals(int phase) const {
  StatTotals totals;
  for (const GroupPlan& plan : plans_) {
    if (plan.phase == phase) add_totals(totals, plan, plan.re_count);
  }
  return totals;
}

int Stimulus::expected_framing_errors(int phase) const {
  int errors = 0;
  for (const GroupPlan& plan : plans_) {
    if (plan.phase == phase) errors += plan.framing_errors;
  }
  return errors;
}

}  // namespace top
