#pragma once

#include <array>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "apb.h"
#include "bound.h"
#include "contexts.h"
#include "dut.h"
#include "options.h"
#include "scoreboard.h"
#include "stimulus.h"

namespace top {

class Bench {
 public:
  Bench(const Options& options, Stimulus& stimulus, VerilatedContext* context);
  int run();

 private:
  // CYCLE
  void step();
  const RxBeat* stream_beat();
  void stream_taken();
  void push_jobs();
  void push_next_plan(bool scribble);
  bool refusal_due() const;
  void push_refused();
  void scribble_staging();
  void sample_engines();

  // FULL QUEUE ROUNDS
  void queue_rounds();
  void time_round();
  void push_timed(int delta);
  bool calibrate(int round);
  long records_before(size_t position) const;

  // PHASES
  bool read_build();
  const RxBeat* first_beat(int phase) const;
  void reset(bool setup = true, const RxBeat* beat = nullptr);
  int run_register_check();
  void start_phase(int phase);
  bool phase_done() const;
  void run_until(const std::function<bool()>& stop);
  void check_registers(int phase);

  // RESULTS
  void fail(const std::string& text);
  void report(int phase);
  void report_downlink(int phase);
  void write_downlink_dump();

  Options options_;
  Stimulus& stimulus_;
  Dut dut_;
  ApbMaster apb_;
  Firmware firmware_;
  Scoreboard scoreboard_;
  DlScoreboard dl_scoreboard_;
  ContextDump dump_;
  LatencyBound bound_;
  std::mt19937_64 rng_;

  // BUILD, read once from reset
  struct Build {
    uint32_t value = 0;
    int max_rx = 0;
    int engines = 0;
    int max_layers = 0;
    int max_k = 0;
  };
  Build build_;

  int phase_ = 0;
  std::vector<int> phase_plans_;  // plan indices of the phase
  std::vector<int> push_plans_;   // plans with a job, in push order
  size_t stream_plan_ = 0;        // position in phase_plans_
  size_t stream_beat_ = 0;
  int idle_ = 0;
  bool pause_done_ = false;
  size_t next_push_ = 0;
  bool pushing_ = false;
  int pushes_done_ = 0;
  int popped_ = 0;
  bool hold_first_ = false;   // the first beat, offered since the first cycle after reset, is not taken yet
  bool taken_in_reset_ = false;  // it was taken in the second cycle after reset
  long reset_end_ = 0;           // first cycle after the last reset
  long refused_before_ = -1;  // push position of the last refused job
  int refusals_ = 0;

  // Output stream hold checks
  bool held_ = false;
  LlrBeat held_beat_;
  bool dl_held_ = false;
  DlBeat dl_held_beat_;

  // Progress and throughput
  long progress_cycle_ = 0;
  long first_beat_cycle_ = -1;
  long done_cycle_ = -1;
  long phase_vectors_ = 0;
  long phase_precoded_ = 0;
  long dl_done_cycle_ = -1;
  long beats_taken_ = 0;
  long beats_refused_ = 0;  // cycles with a beat offered and TREADY low
  long window_cycles_ = 0;
  std::array<long, kMaxEngines> queue_full_{};  // cycles with the engine input queue full
  std::array<int, kMaxEngines> in_stages_{};
  std::array<bool, kMaxEngines> at_loop_limit_{};
  std::array<bool, kMaxEngines> at_large_k_limit_{};
  long stages_full_ = 0;  // times an engine reached its stage limit
  long loop_full_ = 0;    // times an engine reached the loop limit with a long vector in or next
  long large_k_full_ = 0;  // times an engine reached the limit of long vectors at large K
  long watchdog_ = 0;
  long longest_quiet_ = 0;  // cycles without progress, most seen
  std::array<uint64_t, kMaxEngines> completed_{};
  std::array<long, kMaxEngines> last_completion_{};
  std::array<long, kMaxEngines> worst_interval_{};
  EngineStats stats_;
  bool stopped_ = false;

  // Full queue rounds. Each round fills the queue with 8 jobs while the
  // stream waits, offers the start marker of the first in cycle start, and
  // then either reads QUEUE back to back to find the cycle of the pop, or
  // times the push of a ninth job against it.
  enum class RoundState { kDrain, kFill, kArm, kTimed, kRest, kDone };
  RoundState round_state_ = RoundState::kDrain;
  int round_ = 0;
  size_t round_first_ = 0;     // push position of the first job of the round
  long round_wait_ = -1;
  long round_start_ = -1;      // cycle in which the start marker is first offered
  long timed_setup_ = -1;
  bool timed_done_ = false;
  int pop_offset_ = -1;        // first offset from the start at which QUEUE reads 7
  int pop_low_ = 0;            // range of the pop offset after an even calibration
  int pop_high_ = 0;
  std::vector<std::pair<int, int>> queue_reads_;  // offset and LEVEL of a calibration round
  std::vector<std::string> round_results_;
  int scribbles_ = 0;
  int refused_pushes_ = 0;
  int collisions_ = 0;         // pushes refused in the cycle of the pop

  // Register read-back
  uint32_t rob_hwm_ = 0;
  std::vector<std::string> registers_;
  std::vector<std::string> failures_;
};

}  // namespace top
