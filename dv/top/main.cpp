#include <unistd.h>

#include <cstdio>
#include <cstdlib>
#include <memory>

#include "../coverage/coverage_write.h"
#include "bench.h"
#include "options.h"
#include "stimulus.h"
#include "verilated.h"

namespace {

// A lookaside run is handed, with the same arguments, to the lookaside
// harness in the folder of this binary.
void run_lookaside(char** argv) {
  char self[4096];
  const ssize_t length = readlink("/proc/self/exe", self, sizeof self - 1);
  std::string folder = length > 0 ? std::string(self, length) : std::string(argv[0]);
  const size_t slash = folder.rfind('/');
  folder = slash == std::string::npos ? "." : folder.substr(0, slash);
  const std::string binary = folder + "/pra_sim_lookaside";
  if (access(binary.c_str(), X_OK) != 0) {
    std::fprintf(stderr, "pra_sim: %s is missing, build it with make sim-lookaside\n", binary.c_str());
    std::exit(2);
  }
  argv[0] = const_cast<char*>(binary.c_str());
  execv(binary.c_str(), argv);
  std::perror("pra_sim: cannot run pra_sim_lookaside");
  std::exit(2);
}

}  // namespace

int main(int argc, char** argv) {
  for (int index = 1; index + 1 < argc; ++index) {
    if (std::string(argv[index]) == "--variant" && std::string(argv[index + 1]) == "lookaside") run_lookaside(argv);
  }

  const top::Options options = top::parse_options(argc, argv);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // Assertion failures are counted by the bench, which then reports and exits 1
  context->fatalOnError(false);

  std::printf("pra_sim: inline, %d antennas, %d layers, QAM", options.rx, options.layers);
  for (size_t set = 0; set < options.qam_sets.size(); ++set) {
    std::printf("%s", set ? " /" : " ");
    for (size_t layer = 0; layer < options.qam_sets[set].size(); ++layer) {
      std::printf("%s%d", layer ? "," : "", 1 << pra::qam_bits(options.qam_sets[set][layer]));
    }
  }
  std::printf(", K %d, %d segments, alpha %.4f, Es/N0 %.1f dB%s, group %d, %ld vectors, seed %llu\n", options.k,
              options.segments, options.alpha, options.esn0, options.noise_free ? " (noise-free)" : "",
              options.group, options.vectors, static_cast<unsigned long long>(options.seed));
  std::printf("         %s fill, MMSE %s, backpressure %d%%, gap %d", options.fill == pra::Fill::kWorst ? "worst" : "clamped",
              options.mmse ? "on" : "off", options.backpressure, options.gap);
  for (top::Scenario scenario : options.scenarios) std::printf(", %s", top::scenario_name(scenario));
  if (options.reset_mid) std::printf(", reset in mid-traffic");
  if (!options.first_write.empty()) std::printf(", IRQ_ENABLE written in the first cycle after reset");
  if (options.first_beat) std::printf(", s_axis_rx beat offered in the first cycle after reset");
  for (size_t index = 0; index < options.refuse_rx.size(); ++index) {
    std::printf("%s%d", index ? "/" : ", refused jobs of ", options.refuse_rx[index]);
  }
  if (!options.refuse_rx.empty()) std::printf(" antennas");
  if (options.rank_deficient) std::printf(", rank-deficient groups");
  if (options.slow_group) std::printf(", slow groups");
  if (options.full_queue) std::printf(", pushes timed against the pop of a full queue");
  if (options.scribble_staging) std::printf(", staging registers overwritten after every push");
  std::printf("\n");
  if (options.dl || options.mix) {
    char cond[48] = "i.i.d. channels";
    if (options.cond > 0.0) std::snprintf(cond, sizeof cond, "channels of condition number %g", options.cond);
    std::printf("         %s groups, %d antennas, %s, backpressure %d%% on m_axis_dl%s\n",
                options.dl ? "downlink" : "uplink and downlink", options.tx, cond, options.dl_backpressure,
                options.unit_symbols ? ", unit symbols" : "");
  }

  top::Stimulus stimulus(options);
  std::printf("stream scale %.4f, n0 raw %u, alpha raw %u, %zu groups planned\n", stimulus.input_scale(),
              stimulus.n0_raw(), stimulus.alpha_raw(), stimulus.plans().size());
  if (options.dl || options.mix) {
    std::printf("downlink symbol scale %.4f, n0 raw %u\n", stimulus.symbol_scale(), stimulus.dl_n0_raw());
  }
  std::fflush(stdout);

  top::Bench bench(options, stimulus, context.get());
  const int status = bench.run();
  write_coverage(*context);
  std::fflush(stdout);
  return status;
}
