#include <cstdio>
#include <memory>

#include "../coverage/coverage_write.h"
#include "lookaside_bench.h"
#include "lookaside_options.h"
#include "stimulus.h"
#include "verilated.h"

int main(int argc, char** argv) {
  const lookaside::Options options = lookaside::parse_options(argc, argv);
  const top::Options& point = options.stimulus;

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // Assertion failures are counted by the bench, which then reports and exits 1
  context->fatalOnError(false);

  std::printf("pra_sim: lookaside, %d antennas, %d layers, QAM", point.rx, point.layers);
  for (size_t set = 0; set < point.qam_sets.size(); ++set) {
    std::printf("%s", set ? " /" : " ");
    for (size_t layer = 0; layer < point.qam_sets[set].size(); ++layer) {
      std::printf("%s%d", layer ? "," : "", 1 << pra::qam_bits(point.qam_sets[set][layer]));
    }
  }
  std::printf(", K %d, %d segments, alpha %.4f, Es/N0 %.1f dB, group %d, seed %llu\n", point.k, point.segments,
              point.alpha, point.esn0, point.group, static_cast<unsigned long long>(point.seed));
  std::printf("         ring %d, %d descriptors, batch %d, starve %d, memory latency %d, stalls %d%%, bus error %s",
              options.ring, options.jobs, options.batch, options.starve, options.mem_latency, point.backpressure,
              options.bus_errors > 0 && !options.bus_error_given ? "drawn"
                                                                 : lookaside::bus_error_name(options.bus_error));
  if (options.bus_errors > 0) std::printf(" x %d on drawn descriptors", options.bus_errors);
  for (lookaside::BadDescriptor bad : options.bad) std::printf(", bad %s", lookaside::bad_descriptor_name(bad));
  if (options.near_4k) std::printf(", buffers below 4 KB boundaries");
  if (options.reset_at == lookaside::ResetPoint::kDrain) {
    std::printf(", reset in the %s", lookaside::reset_point_name(options.reset_at));
  } else if (options.reset_at != lookaside::ResetPoint::kNone) {
    std::printf(", reset in the %s of a drawn job", lookaside::reset_point_name(options.reset_at));
  } else if (point.reset_mid) {
    std::printf(", reset in mid-job");
  }
  if (!point.first_write.empty()) std::printf(", %s written in the first cycle after reset", point.first_write.c_str());
  if (options.irq_bus_error) std::printf(", interrupt on bus errors only");
  if (options.status_error_after_abort) std::printf(", status write errors after aborts");
  if (options.collide != lookaside::Collide::kNone) {
    std::printf(", %s after error responses", lookaside::collide_name(options.collide));
  }
  if (options.disable_mid > 0) std::printf(", ENABLE cleared %d times in mid-traffic", options.disable_mid);
  if (options.doorbell_full) std::printf(", doorbells on a full ring");
  if (options.ring_refusal != lookaside::RingRefusal::kNone) {
    std::printf(", refused ring writes: %s", lookaside::ring_refusal_name(options.ring_refusal));
  }
  if (options.restart != lookaside::Restart::kNone) {
    std::printf(", ring restart %s", lookaside::restart_name(options.restart));
  }
  std::printf("\n");

  top::Stimulus stimulus(point);
  std::printf("stream scale %.4f, n0 raw %u, alpha raw %u, %zu groups planned\n", stimulus.input_scale(),
              stimulus.n0_raw(), stimulus.alpha_raw(), stimulus.plans().size());
  std::fflush(stdout);

  lookaside::Bench bench(options, stimulus, context.get());
  const int status = bench.run();
  write_coverage(*context);
  std::fflush(stdout);
  return status;
}
