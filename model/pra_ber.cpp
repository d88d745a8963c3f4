#include <algorithm>
#include <array>
#include <atomic>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <iostream>
#include <random>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "pra_detect_model.h"
#include "pra_group_model.h"
#include "pra_qam.h"
#include "pra_ref_kbest.h"

using namespace pra;

namespace {

struct Options {
  int k = 32;
  std::vector<Qam> qam{Qam::k64};
  double esn0_first = 14.0;
  double esn0_last = 24.0;
  double esn0_step = 0.5;
  long vectors = 200000;
  int rx = 64;
  int layers = 4;
  double alpha = 0.25;
  int segments = 16;
  uint64_t seed = 1;
  int group = 16;
  int threads = 0;
  double target_ber = 1e-3;
  double max_gap = -1.0;
  bool stats = false;
  std::string case_file;
};

[[noreturn]] void usage(const char* message) {
  std::fprintf(stderr, "pra_ber: %s\n", message);
  std::fprintf(stderr,
               "usage: pra_ber [--k K] [--qam 64|4,16,..] [--esn0 first:last:step] [--vectors N] [--rx N]\n"
               "               [--layers N] [--alpha A] [--segments L] [--seed S] [--group G] [--threads T]\n"
               "               [--max-gap dB] [--stats 1]\n"
               "       pra_ber --case FILE\n");
  std::exit(2);
}

Qam parse_qam(const std::string& text) {
  const int order = std::atoi(text.c_str());
  switch (order) {
    case 4: return Qam::kQpsk;
    case 16: return Qam::k16;
    case 64: return Qam::k64;
    case 256: return Qam::k256;
    default: usage("QAM order must be 4, 16, 64 or 256");
  }
}

Options parse(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    const std::string flag = argv[index];
    if (index + 1 >= argc) usage(("missing value for " + flag).c_str());
    const std::string value = argv[++index];
    if (flag == "--k") {
      options.k = std::atoi(value.c_str());
    } else if (flag == "--qam") {
      options.qam.clear();
      std::stringstream stream(value);
      std::string item;
      while (std::getline(stream, item, ',')) options.qam.push_back(parse_qam(item));
    } else if (flag == "--esn0") {
      if (std::sscanf(value.c_str(), "%lf:%lf:%lf", &options.esn0_first, &options.esn0_last, &options.esn0_step) != 3) {
        if (std::sscanf(value.c_str(), "%lf", &options.esn0_first) != 1) usage("bad --esn0");
        options.esn0_last = options.esn0_first;
        options.esn0_step = 1.0;
      }
    } else if (flag == "--vectors") {
      options.vectors = std::atol(value.c_str());
    } else if (flag == "--rx") {
      options.rx = std::atoi(value.c_str());
    } else if (flag == "--layers") {
      options.layers = std::atoi(value.c_str());
    } else if (flag == "--alpha") {
      options.alpha = std::atof(value.c_str());
    } else if (flag == "--segments") {
      options.segments = std::atoi(value.c_str());
    } else if (flag == "--seed") {
      options.seed = std::strtoull(value.c_str(), nullptr, 10);
    } else if (flag == "--group") {
      options.group = std::atoi(value.c_str());
    } else if (flag == "--threads") {
      options.threads = std::atoi(value.c_str());
    } else if (flag == "--max-gap") {
      options.max_gap = std::atof(value.c_str());
    } else if (flag == "--stats") {
      options.stats = value != "0";
    } else if (flag == "--case") {
      options.case_file = value;
    } else {
      usage(("unknown option " + flag).c_str());
    }
  }
  if (options.k < 1 || options.k > kMaxK) usage("K must be 1 to 64");
  if (options.rx < 1 || options.rx > kMaxRx) usage("--rx must be 1 to 64");
  if (options.layers < 1 || options.layers > kMaxLayers || options.layers > options.rx) usage("bad --layers");
  if (options.segments < 1 || options.segments > kMaxSegments) usage("--segments must be 1 to 16");
  if (options.group < 1 || options.group > kMaxGroupSize) usage("--group must be 1 to 16");
  if (options.alpha <= 0.0 || options.alpha >= 256.0) usage("--alpha must lie in (0, 256)");
  if (options.esn0_step <= 0.0 || options.esn0_last < options.esn0_first) usage("bad --esn0 range");
  if (options.vectors < 1) usage("--vectors must be positive");
  return options;
}

// CASE FILES
// Each case: "case n_rx n_layers k segments alpha n0 gain mmse fill re_count qam...",
// then n_layers lines "h re im ..." and re_count lines "y re im ...", raw s0.15.
int run_cases(const std::string& path) {
  std::ifstream file(path);
  if (!file) {
    std::fprintf(stderr, "pra_ber: cannot open %s\n", path.c_str());
    return 1;
  }
  auto read_samples = [&](const char* tag, int n_rx) {
    std::string word;
    file >> word;
    if (word != tag) throw std::runtime_error(std::string("expected ") + tag);
    std::vector<Cplx16> row(n_rx);
    for (auto& sample : row) {
      int re = 0;
      int im = 0;
      file >> re >> im;
      sample = {static_cast<int16_t>(re), static_cast<int16_t>(im)};
    }
    return row;
  };

  int case_index = 0;
  std::string word;
  try {
    while (file >> word) {
      if (word != "case") throw std::runtime_error("expected case, got " + word);
      Job job;
      int mmse = 0;
      int fill = 0;
      int re_count = 0;
      long n0 = 0;
      int alpha = 0;
      int gain = 0;
      file >> job.n_rx >> job.n_layers >> job.k >> job.segments >> alpha >> n0 >> gain >> mmse >> fill >> re_count;
      job.alpha = static_cast<uint16_t>(alpha);
      job.n0 = static_cast<uint32_t>(n0);
      job.gain = static_cast<uint16_t>(gain);
      job.mmse = mmse != 0;
      job.fill = fill ? Fill::kWorst : Fill::kClamped;
      job.group_size = re_count;
      for (int layer = 0; layer < job.n_layers; ++layer) {
        int code = 0;
        file >> code;
        job.qam[layer] = static_cast<Qam>(code & 3);
      }
      if (!file) throw std::runtime_error("bad case header");

      ChannelCols h;
      for (int layer = 0; layer < job.n_layers; ++layer) h.push_back(read_samples("h", job.n_rx));
      Samples y;
      for (int re = 0; re < re_count; ++re) y.push_back(read_samples("y", job.n_rx));
      if (!file) throw std::runtime_error("truncated case");

      const GroupResult group = group_model(job, h, y);
      std::printf("ctx %d exp %d radius %u perm", case_index, group.ctx.exp, group.ctx.radius);
      for (int depth = 0; depth < job.n_layers; ++depth) std::printf(" %d", group.ctx.perm[depth]);
      std::printf("\n");
      for (const Vector& vector : group.vectors) {
        const DetectResult result = detect(group.ctx, vector);
        std::printf("llr %d %d", case_index, vector.re);
        for (int8_t value : result.llr.record.llr) std::printf(" %d", value);
        std::printf("\nhard %d %d", case_index, vector.re);
        for (uint8_t bit : result.llr.hard_bits) std::printf(" %d", bit);
        int retries = 0;
        int fallbacks = 0;
        int dropped = 0;
        for (const auto& stage : result.stages) {
          retries += stage.retries;
          fallbacks += stage.fallbacks;
          dropped += stage.dropped;
        }
        std::printf("\nstats %d %d leaves %d retries %d fallbacks %d dropped %d\n", case_index, vector.re,
                    result.llr.leaves, retries, fallbacks, dropped);
      }
      ++case_index;
    }
  } catch (const std::exception& error) {
    std::fprintf(stderr, "pra_ber: %s: case %d: %s\n", path.c_str(), case_index, error.what());
    return 1;
  }
  return 0;
}

// SWEEP
struct PointResult {
  std::atomic<long> bits{0};
  std::atomic<long> errors_model{0};
  std::atomic<long> errors_ref{0};
  std::atomic<long> retries{0};
  std::atomic<long> fallbacks{0};
  std::atomic<long> dropped{0};
  std::atomic<long> clipped{0};
  std::array<std::atomic<long>, kMaxLayers> fetched{};
  std::array<std::atomic<long>, kMaxLayers> examined{};
  std::array<std::atomic<long>, kMaxLayers> stored{};
};

uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

int16_t quantize(double value, std::atomic<long>& clipped) {
  const long raw = std::lround(value * 32768.0);
  if (raw > 32767 || raw < -32768) {
    ++clipped;
    return static_cast<int16_t>(std::clamp(raw, -32768L, 32767L));
  }
  return static_cast<int16_t>(raw);
}

void run_group(const Options& options, const Job& job, double n0, double input_scale, uint64_t group_seed,
               int re_count, PointResult& point) {
  std::mt19937_64 rng(group_seed);
  std::normal_distribution<double> normal(0.0, 1.0);
  const int n = options.layers;
  const int n_rx = options.rx;

  // Channel, entries CN(0, 1/N_r)
  const double h_sigma = std::sqrt(0.5 / n_rx);
  std::vector<std::vector<Complex>> h(n, std::vector<Complex>(n_rx));
  for (auto& column : h) {
    for (auto& tap : column) tap = Complex(normal(rng), normal(rng)) * h_sigma;
  }
  ChannelCols h_raw(n, std::vector<Cplx16>(n_rx));
  for (int layer = 0; layer < n; ++layer) {
    for (int ant = 0; ant < n_rx; ++ant) {
      h_raw[layer][ant] = {quantize(h[layer][ant].real() * input_scale, point.clipped),
                           quantize(h[layer][ant].imag() * input_scale, point.clipped)};
    }
  }

  // Unit-energy symbols and noise of variance N0
  const double noise_sigma = std::sqrt(0.5 * n0);
  std::vector<std::vector<uint8_t>> sent(re_count);
  std::vector<std::vector<Complex>> y(re_count, std::vector<Complex>(n_rx));
  Samples y_raw(re_count, std::vector<Cplx16>(n_rx));
  for (int re = 0; re < re_count; ++re) {
    std::vector<Complex> x(n);
    for (int layer = 0; layer < n; ++layer) {
      const Qam qam = job.qam[layer];
      const uint32_t word = static_cast<uint32_t>(rng() & ((1u << qam_bits(qam)) - 1));
      for (int b = 0; b < qam_bits(qam); ++b) sent[re].push_back((word >> b) & 1);
      const Point symbol = qam_map(qam, word);
      x[layer] = Complex(symbol.i, symbol.q) * qam_scale(qam);
    }
    for (int ant = 0; ant < n_rx; ++ant) {
      Complex sum(normal(rng) * noise_sigma, normal(rng) * noise_sigma);
      for (int layer = 0; layer < n; ++layer) sum += h[layer][ant] * x[layer];
      y[re][ant] = sum;
      y_raw[re][ant] = {quantize(sum.real() * input_scale, point.clipped),
                        quantize(sum.imag() * input_scale, point.clipped)};
    }
  }

  // Fixed-point path
  const GroupResult group = group_model(job, h_raw, y_raw);
  long errors_model = 0;
  long errors_ref = 0;
  long bits = 0;
  for (int re = 0; re < re_count; ++re) {
    const DetectResult detected = detect(group.ctx, group.vectors[re]);
    const RefResult reference = ref_kbest(job, h, y[re], n0);
    for (size_t b = 0; b < sent[re].size(); ++b) {
      errors_model += detected.llr.hard_bits[b] != sent[re][b];
      errors_ref += reference.hard_bits[b] != sent[re][b];
    }
    bits += static_cast<long>(sent[re].size());
    for (int depth = 0; depth < n; ++depth) {
      const StageStats& stage = detected.stages[depth];
      point.retries += stage.retries;
      point.fallbacks += stage.fallbacks;
      point.dropped += stage.dropped;
      point.fetched[depth] += stage.fetched;
      point.examined[depth] += stage.examined;
      point.stored[depth] += stage.stored;
    }
  }
  point.bits += bits;
  point.errors_model += errors_model;
  point.errors_ref += errors_ref;
}

// Es/N0 at which log BER crosses the target, by linear interpolation in dB
bool crossing(const std::vector<double>& esn0, const std::vector<double>& ber, double target, double& result) {
  for (size_t index = 0; index + 1 < esn0.size(); ++index) {
    const double upper = ber[index];
    const double lower = ber[index + 1];
    if (upper >= target && lower < target && lower > 0.0) {
      const double fraction = (std::log10(upper) - std::log10(target)) / (std::log10(upper) - std::log10(lower));
      result = esn0[index] + fraction * (esn0[index + 1] - esn0[index]);
      return true;
    }
    if (upper >= target && lower == 0.0) {
      result = esn0[index + 1];
      return false;
    }
  }
  return false;
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse(argc, argv);
  if (!options.case_file.empty()) return run_cases(options.case_file);

  Job job;
  job.n_rx = options.rx;
  job.n_layers = options.layers;
  for (int layer = 0; layer < kMaxLayers; ++layer) {
    job.qam[layer] = options.qam[std::min<size_t>(layer, options.qam.size() - 1)];
  }
  job.k = options.k;
  job.segments = options.segments;
  job.alpha = static_cast<uint16_t>(std::lround(options.alpha * 256.0));
  job.gain = 4096;
  job.group_size = options.group;

  // Input scale keeps y inside s0.15 with about 9 sigma of headroom at 64 antennas and 4 layers
  const double input_scale = 0.5 * std::min(1.0, std::sqrt(static_cast<double>(options.rx) / (16.0 * options.layers)));

  int threads = options.threads > 0 ? options.threads : static_cast<int>(std::thread::hardware_concurrency());
  threads = std::max(1, std::min(threads, 64));

  std::vector<double> esn0_points;
  for (double esn0 = options.esn0_first; esn0 <= options.esn0_last + 1e-9; esn0 += options.esn0_step) {
    esn0_points.push_back(esn0);
  }

  std::printf("pra_ber: %d x %d, K %d, alpha %.4f (raw %u), %d segments, group %d, %ld vectors a point, seed %llu\n",
              options.rx, options.layers, options.k, job.alpha / 256.0, job.alpha, options.segments, options.group,
              options.vectors, static_cast<unsigned long long>(options.seed));
  std::printf("%8s %12s %12s %10s %10s %8s %9s %8s %8s\n", "Es/N0", "BER model", "BER ref", "err model", "err ref",
              "retries", "fallbacks", "drops", "clipped");

  std::vector<double> ber_model;
  std::vector<double> ber_ref;
  const long groups = (options.vectors + options.group - 1) / options.group;
  for (size_t point_index = 0; point_index < esn0_points.size(); ++point_index) {
    const double esn0 = esn0_points[point_index];
    const double n0 = std::pow(10.0, -esn0 / 10.0);
    Job point_job = job;
    point_job.n0 = static_cast<uint32_t>(
        std::min(4294967295.0, std::round(n0 * input_scale * input_scale * 4294967296.0)));

    PointResult result;
    std::atomic<long> next{0};
    auto worker = [&]() {
      for (long group = next++; group < groups; group = next++) {
        const int re_count = static_cast<int>(std::min<long>(options.group, options.vectors - group * options.group));
        const uint64_t group_seed = mix(mix(options.seed) ^ mix(point_index * 0x100000000ull + group));
        run_group(options, point_job, n0, input_scale, group_seed, re_count, result);
      }
    };
    std::vector<std::thread> pool;
    for (int index = 0; index < threads; ++index) pool.emplace_back(worker);
    for (auto& thread : pool) thread.join();

    const double bits = static_cast<double>(result.bits);
    ber_model.push_back(result.errors_model / bits);
    ber_ref.push_back(result.errors_ref / bits);
    std::printf("%8.2f %12.4e %12.4e %10ld %10ld %8ld %9ld %8ld %8ld\n", esn0, ber_model.back(), ber_ref.back(),
                result.errors_model.load(), result.errors_ref.load(), result.retries.load(),
                result.fallbacks.load(), result.dropped.load(), result.clipped.load());
    if (options.stats) {
      for (int depth = 0; depth < options.layers; ++depth) {
        const double vectors = static_cast<double>(options.vectors);
        std::printf("         depth %d: survivors %.2f, examined %.2f, stored %.2f per vector\n", depth,
                    result.fetched[depth] / vectors, result.examined[depth] / vectors, result.stored[depth] / vectors);
      }
    }
    std::fflush(stdout);
  }

  double cross_model = 0.0;
  double cross_ref = 0.0;
  const bool model_found = crossing(esn0_points, ber_model, options.target_ber, cross_model);
  const bool ref_found = crossing(esn0_points, ber_ref, options.target_ber, cross_ref);
  if (!model_found || !ref_found) {
    std::printf("FAIL: BER %.0e not bracketed (model %s, reference %s)\n", options.target_ber,
                model_found ? "bracketed" : "not bracketed", ref_found ? "bracketed" : "not bracketed");
    return 1;
  }
  const double gap = cross_model - cross_ref;
  std::printf("BER %.0e at Es/N0: model %.3f dB, reference %.3f dB, gap %.3f dB (target 0.3 dB: %s)\n",
              options.target_ber, cross_model, cross_ref, gap, gap <= 0.3 ? "met" : "missed");
  if (options.max_gap >= 0.0 && gap > options.max_gap) {
    std::printf("FAIL: gap above %.3f dB\n", options.max_gap);
    return 1;
  }
  return 0;
}
