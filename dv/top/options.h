#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "pra_types.h"

namespace top {

enum class Scenario {
  kNone,
  kDropTlast,
  kTlastChannel,
  kTlastSample,
  kSeqGap,
  kStaleGroup,
};

struct Options {
  std::string variant = "inline";
  int rx = 64;
  int layers = 4;
  std::vector<std::vector<pra::Qam>> qam_sets{{pra::Qam::k64}};  // one set per group, cycled
  int k = 32;
  int segments = 16;
  double alpha = 0.25;

  // Per-group values, cycled over the groups; the scalars above hold the first
  // (layers: the largest)
  std::vector<int> layer_list;
  std::vector<int> k_list;
  std::vector<int> segment_list;
  std::vector<double> alpha_list;
  double esn0 = 20.0;
  long vectors = 64;
  int group = 16;
  uint64_t seed = 1;
  bool mmse = false;
  pra::Fill fill = pra::Fill::kClamped;
  int backpressure = 0;  // percent of cycles with TREADY low
  int dl_backpressure = -1;  // m_axis_dl, same as backpressure when negative
  int gap = 0;           // idle cycles between input beats, 0 to gap
  double gain = 1.0;

  std::vector<Scenario> scenarios;
  bool reset_mid = false;
  bool two_batches = false;  // groups split as for reset_mid, for a bench that restarts between the batches
  std::string register_map;  // table of dv/py/regmap.py, checked from reset with no traffic
  std::string first_write;  // irq-enable or ring-base, written in the first cycle after reset
  bool rank_deficient = false;
  bool all_fail = false;
  bool agree = false;
  bool noise_free = false;
  bool slow_group = false;
  bool scribble_staging = false;  // random staging values after every accepted push
  bool full_queue = false;  // rounds that fill the queue and time a push against the pop of a start marker
  bool first_beat = false;  // s_axis_rx offers its first beat in the first cycle after reset
  std::vector<int> refuse_rx;  // antenna counts above BUILD.MAX_RX, pushed between the jobs and refused
  long expect_build = -1;   // BUILD value, checked when not negative

  // Downlink
  bool dl = false;          // every group is a downlink group
  bool mix = false;         // uplink and downlink groups by turns
  int tx = -1;              // antennas of downlink groups, rx when negative
  double cond = 0.0;        // condition number of downlink channels, 0 for i.i.d.
  bool unit_symbols = false;
  bool example_channel = false;  // h proportional to [1, j] on every downlink group
  double min_sqnr = -1.0;   // dB, checked when not negative
  double symbol_scale = 0.0;  // downlink symbol scale, 0 for the default rule
  long min_rails = 0;       // output samples that must reach the rails
  bool check_precoded = false;
  std::string dump_dl;      // JSON lines of the downlink groups and output samples

  double max_cycles_per_vector = -1.0;  // average per engine, checked when not negative
  int require_full = 0;        // times the engines must reach their loop limit
  int require_stage_full = 0;  // times the engines must reach their stage limit
  int require_overlap = 0;  // groups that must start with older vectors on every engine
  int require_retry_overlap = 0;  // retries that must happen with another vector in the stages
  long watchdog = 20000;  // cycles without progress, raised for long jobs unless given
  int show = 5;           // mismatches printed as cases
  std::string dump;       // JSON lines of the contexts seen at the engines

  // Operating point options given on the command line
  bool k_given = false;
  bool esn0_given = false;
  bool alpha_given = false;
  bool watchdog_given = false;
};

// Exits with status 2 on a bad option or an unbuilt variant
Options parse_options(int argc, char** argv);

// Takes one stimulus or bench option, with value() fetching its argument.
// Returns false for a flag it does not know.
bool parse_flag(Options& options, const std::string& flag, const std::function<std::string()>& value);

// Applies the defaults of the directed cases and checks the ranges
void check_options(Options& options);

// Prints the throughput verdict against --max-cycles-per-vector and returns
// the failure text, empty when the figure meets the limit or none is given.
std::string throughput_verdict(double per_engine, const std::string& over, double limit);

[[noreturn]] void usage(const std::string& message);

const char* scenario_name(Scenario scenario);

}  // namespace top
