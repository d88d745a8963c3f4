#include "options.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

namespace top {

[[noreturn]] void usage(const std::string& message) {
  std::fprintf(stderr, "pra_sim: %s\n", message.c_str());
  std::fprintf(stderr,
               "usage: pra_sim --variant inline [--rx N] [--layers N[/N..]] [--qam q0,q1,..[/q0,q1,..]]\n"
               "               [--k K[/K..]] [--segments L[/L..]] [--alpha A[/A..]] [--esn0 dB] [--vectors N] [--group G] [--seed S]\n"
               "               [--mmse] [--fill clamped|worst] [--backpressure P] [--gap N] [--gain G]\n"
               "               [--drop-tlast] [--spurious-tlast channel|sample] [--seq-gap] [--stale-group]\n"
               "               [--reset-mid] [--rank-deficient] [--all-fail] [--agree] [--noise-free]\n"
               "               [--slow-group] [--full-queue] [--scribble-staging] [--require-full N] [--watchdog N]\n"
               "               [--require-stage-full N] [--require-overlap N] [--first-beat] [--refuse-rx N[/N..]]\n"
               "               [--expect-build VALUE] [--require-retry-overlap N] [--max-cycles-per-vector C]\n"
               "               [--dump FILE] [--first-write irq-enable] [--register-map FILE]\n"
               "               [--dl | --mix] [--tx N] [--cond C] [--dl-backpressure P] [--unit-symbols]\n"
               "               [--example-channel] [--min-sqnr DB] [--check-precoded] [--dump-dl FILE]\n"
               "               [--symbol-scale S] [--min-rails N]\n");
  std::exit(2);
}

namespace {

pra::Qam parse_qam(const std::string& text) {
  const int order = std::atoi(text.c_str());
  switch (order) {
    case 4: return pra::Qam::kQpsk;
    case 16: return pra::Qam::k16;
    case 64: return pra::Qam::k64;
    case 256: return pra::Qam::k256;
    default: usage("QAM order must be 4, 16, 64 or 256, not " + text);
  }
}

std::vector<std::vector<pra::Qam>> parse_qam_sets(const std::string& text) {
  std::vector<std::vector<pra::Qam>> sets;
  std::stringstream groups(text);
  std::string group;
  while (std::getline(groups, group, '/')) {
    std::vector<pra::Qam> set;
    std::stringstream items(group);
    std::string item;
    while (std::getline(items, item, ',')) set.push_back(parse_qam(item));
    if (set.empty()) usage("empty QAM list");
    sets.push_back(set);
  }
  if (sets.empty()) usage("empty QAM list");
  return sets;
}

}  // namespace

const char* scenario_name(Scenario scenario) {
  switch (scenario) {
    case Scenario::kNone: return "none";
    case Scenario::kDropTlast: return "missing TLAST";
    case Scenario::kTlastChannel: return "spurious TLAST in the channel part";
    case Scenario::kTlastSample: return "spurious TLAST in the sample part";
    case Scenario::kSeqGap: return "sequence gap";
    case Scenario::kStaleGroup: return "stale group resent";
  }
  return "?";
}

// Values separated by slashes, one per group
template <typename T>
std::vector<T> parse_list(const std::string& text) {
  std::vector<T> list;
  std::stringstream items(text);
  std::string item;
  while (std::getline(items, item, '/')) list.push_back(static_cast<T>(std::atof(item.c_str())));
  if (list.empty()) usage("empty list " + text);
  return list;
}

bool parse_flag(Options& options, const std::string& flag, const std::function<std::string()>& value) {
  if (flag == "--variant") {
    options.variant = value();
  } else if (flag == "--dl") {
    options.dl = true;
  } else if (flag == "--mix") {
    options.mix = true;
  } else if (flag == "--tx") {
    options.tx = std::atoi(value().c_str());
  } else if (flag == "--cond") {
    options.cond = std::atof(value().c_str());
  } else if (flag == "--dl-backpressure") {
    options.dl_backpressure = std::atoi(value().c_str());
  } else if (flag == "--unit-symbols") {
    options.unit_symbols = true;
  } else if (flag == "--example-channel") {
    options.example_channel = true;
  } else if (flag == "--min-sqnr") {
    options.min_sqnr = std::atof(value().c_str());
  } else if (flag == "--symbol-scale") {
    options.symbol_scale = std::atof(value().c_str());
  } else if (flag == "--min-rails") {
    options.min_rails = std::atol(value().c_str());
  } else if (flag == "--check-precoded") {
    options.check_precoded = true;
  } else if (flag == "--dump-dl") {
    options.dump_dl = value();
  } else if (flag == "--rx") {
    options.rx = std::atoi(value().c_str());
  } else if (flag == "--layers") {
    options.layer_list = parse_list<int>(value());
  } else if (flag == "--qam") {
    options.qam_sets = parse_qam_sets(value());
  } else if (flag == "--k") {
    options.k_list = parse_list<int>(value());
    options.k_given = true;
  } else if (flag == "--segments") {
    options.segment_list = parse_list<int>(value());
  } else if (flag == "--alpha") {
    options.alpha_list = parse_list<double>(value());
    options.alpha_given = true;
  } else if (flag == "--esn0") {
    options.esn0 = std::atof(value().c_str());
    options.esn0_given = true;
  } else if (flag == "--vectors") {
    options.vectors = std::atol(value().c_str());
  } else if (flag == "--group") {
    options.group = std::atoi(value().c_str());
  } else if (flag == "--seed") {
    options.seed = std::strtoull(value().c_str(), nullptr, 10);
  } else if (flag == "--mmse") {
    options.mmse = true;
  } else if (flag == "--fill") {
    const std::string mode = value();
    if (mode == "clamped") {
      options.fill = pra::Fill::kClamped;
    } else if (mode == "worst") {
      options.fill = pra::Fill::kWorst;
    } else {
      usage("--fill takes clamped or worst");
    }
  } else if (flag == "--backpressure") {
    options.backpressure = std::atoi(value().c_str());
  } else if (flag == "--gap") {
    options.gap = std::atoi(value().c_str());
  } else if (flag == "--gain") {
    options.gain = std::atof(value().c_str());
  } else if (flag == "--drop-tlast") {
    options.scenarios.push_back(Scenario::kDropTlast);
  } else if (flag == "--spurious-tlast") {
    const std::string part = value();
    if (part == "channel") {
      options.scenarios.push_back(Scenario::kTlastChannel);
    } else if (part == "sample") {
      options.scenarios.push_back(Scenario::kTlastSample);
    } else {
      usage("--spurious-tlast takes channel or sample");
    }
  } else if (flag == "--seq-gap") {
    options.scenarios.push_back(Scenario::kSeqGap);
  } else if (flag == "--stale-group") {
    options.scenarios.push_back(Scenario::kStaleGroup);
  } else if (flag == "--reset-mid") {
    options.reset_mid = true;
  } else if (flag == "--register-map") {
    options.register_map = value();
  } else if (flag == "--first-write") {
    options.first_write = value();
  } else if (flag == "--rank-deficient") {
    options.rank_deficient = true;
  } else if (flag == "--all-fail") {
    options.all_fail = true;
  } else if (flag == "--agree") {
    options.agree = true;
  } else if (flag == "--noise-free") {
    options.noise_free = true;
  } else if (flag == "--slow-group") {
    options.slow_group = true;
  } else if (flag == "--full-queue") {
    options.full_queue = true;
  } else if (flag == "--first-beat") {
    options.first_beat = true;
  } else if (flag == "--refuse-rx") {
    options.refuse_rx = parse_list<int>(value());
  } else if (flag == "--expect-build") {
    options.expect_build = std::strtol(value().c_str(), nullptr, 0);
  } else if (flag == "--scribble-staging") {
    options.scribble_staging = true;
  } else if (flag == "--max-cycles-per-vector") {
    options.max_cycles_per_vector = std::atof(value().c_str());
  } else if (flag == "--require-full") {
    options.require_full = std::atoi(value().c_str());
  } else if (flag == "--require-stage-full") {
    options.require_stage_full = std::atoi(value().c_str());
  } else if (flag == "--require-overlap") {
    options.require_overlap = std::atoi(value().c_str());
  } else if (flag == "--require-retry-overlap") {
    options.require_retry_overlap = std::atoi(value().c_str());
  } else if (flag == "--watchdog") {
    options.watchdog = std::atol(value().c_str());
    options.watchdog_given = true;
  } else if (flag == "--dump") {
    options.dump = value();
  } else {
    return false;
  }
  return true;
}

void check_options(Options& options) {
  // Directed cases pick their own operating point unless it is given
  if (options.all_fail && !options.alpha_given) options.alpha = 1.0 / 256.0;
  if (options.agree) {
    if (!options.esn0_given) options.esn0 = 35.0;
    if (!options.k_given) options.k = 2;
  }
  if (options.layer_list.empty()) options.layer_list = {options.layers};
  if (options.k_list.empty()) options.k_list = {options.k};
  if (options.segment_list.empty()) options.segment_list = {options.segments};
  if (options.alpha_list.empty()) options.alpha_list = {options.alpha};
  options.layers = *std::max_element(options.layer_list.begin(), options.layer_list.end());
  options.k = options.k_list.front();
  options.segments = options.segment_list.front();
  options.alpha = options.alpha_list.front();

  if (options.tx < 0) options.tx = options.rx;
  if (options.dl_backpressure < 0) options.dl_backpressure = options.backpressure;
  if (options.dl && options.mix) usage("--dl and --mix exclude each other");

  if (options.rx < 1 || options.rx > pra::kMaxRx) usage("--rx must be 1 to 64");
  if (options.tx < 1 || options.tx > pra::kMaxRx) usage("--tx must be 1 to 64");
  for (int layers : options.layer_list) {
    if (layers < 1 || layers > pra::kMaxLayers) usage("bad --layers");
  }
  if (!options.dl && options.layers > options.rx) usage("--layers must not exceed --rx");
  if ((options.dl || options.mix) && options.layers > options.tx) usage("--layers must not exceed --tx");
  if (options.cond != 0.0 && options.cond < 1.0) usage("--cond must be at least 1");
  if (options.dl_backpressure > 95) usage("--dl-backpressure must be 0 to 95");
  if (options.example_channel && (options.tx != 2 || options.layers != 1)) {
    usage("--example-channel needs --tx 2 --layers 1");
  }
  if ((options.unit_symbols || options.example_channel || options.min_sqnr >= 0.0 || !options.dump_dl.empty()) && !options.dl && !options.mix) {
    usage("--unit-symbols, --example-channel, --min-sqnr and --dump-dl need --dl or --mix");
  }
  if ((options.symbol_scale != 0.0 || options.min_rails != 0) && !options.dl && !options.mix) {
    usage("--symbol-scale and --min-rails need --dl or --mix");
  }
  if (options.max_cycles_per_vector >= 0.0 && (options.dl || !options.register_map.empty())) {
    usage("--max-cycles-per-vector needs uplink groups, so it excludes --dl and --register-map");
  }
  if (options.symbol_scale < 0.0 || options.symbol_scale > 2.0) usage("--symbol-scale must lie in (0, 2]");
  if (options.min_rails < 0) usage("--min-rails must not be negative");
  for (int k : options.k_list) {
    if (k < 1 || k > pra::kMaxK) usage("--k must be 1 to 64");
  }
  for (int segments : options.segment_list) {
    if (segments < 1 || segments > pra::kMaxSegments) usage("--segments must be 1 to 16");
  }
  for (double alpha : options.alpha_list) {
    if (alpha <= 0.0 || alpha >= 256.0) usage("--alpha must lie in (0, 256)");
  }
  if (options.group < 1 || options.group > pra::kMaxGroupSize) usage("--group must be 1 to 16");
  if (options.vectors < 1) usage("--vectors must be positive");
  if (options.backpressure < 0 || options.backpressure > 95) usage("--backpressure must be 0 to 95");
  if (options.gap < 0) usage("--gap must not be negative");
  if (options.watchdog < 1) usage("--watchdog must be positive");
  if (options.gain <= 0.0 || options.gain >= 16.0) usage("--gain must lie in (0, 16)");
  if (options.slow_group && options.group < 7) usage("--slow-group needs a group size of at least 7");
  if (options.full_queue && (!options.scenarios.empty() || options.reset_mid || options.dl || options.mix)) {
    usage("--full-queue takes uplink groups without framing cases or resets");
  }
  if (options.full_queue && (!options.refuse_rx.empty() || options.first_beat)) {
    usage("--full-queue times its own pushes and beats, so it takes neither --refuse-rx nor --first-beat");
  }

  // N_RX is a 7-bit field, and the bench checks each count against BUILD.MAX_RX
  for (int rx : options.refuse_rx) {
    if (rx < 1 || rx > 127) usage("--refuse-rx takes antenna counts of 1 to 127");
  }
  if (options.expect_build > 0xFFFFFFFFL) usage("--expect-build takes a 32-bit value");
  const bool lookaside = options.variant == "lookaside";
  const bool ring_write = options.first_write == "ring-base" || options.first_write == "ring-restart";
  if (!options.first_write.empty() && options.first_write != "irq-enable" && !(lookaside && ring_write)) {
    usage(lookaside ? "--first-write takes irq-enable, ring-base or ring-restart" : "--first-write takes irq-enable");
  }
}

std::string throughput_verdict(double per_engine, const std::string& over, double limit) {
  if (limit < 0.0) {
    std::printf("throughput: %.2f cycles per vector per engine%s, no limit given\n", per_engine, over.c_str());
    return "";
  }
  const bool met = per_engine > 0.0 && per_engine <= limit;
  std::printf("throughput: %.2f cycles per vector per engine%s against the limit of %.1f: %s\n", per_engine,
              over.c_str(), limit, met ? "PASS" : "MISS");
  if (per_engine <= 0.0) return "no vector was counted, so the throughput is undefined";
  if (met) return "";
  char text[96];
  std::snprintf(text, sizeof text, "%.2f cycles per vector per engine, above the limit of %.1f", per_engine, limit);
  return text;
}

Options parse_options(int argc, char** argv) {
  Options options;
  for (int index = 1; index < argc; ++index) {
    const std::string flag = argv[index];
    if (flag.rfind("+", 0) == 0) continue;  // Verilator plusargs
    auto value = [&]() -> std::string {
      if (index + 1 >= argc) usage("missing value for " + flag);
      return argv[++index];
    };
    if (!parse_flag(options, flag, value)) usage("unknown option " + flag);
  }

  if (options.variant != "inline") usage("--variant must be inline or lookaside");
  check_options(options);
  return options;
}

}  // namespace top
