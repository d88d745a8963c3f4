#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <functional>

#include "pra_regs.h"
#include "register_check.h"

namespace top {

namespace {

constexpr int kResetCycles = 4;
constexpr int kQueueLimit = 7;  // jobs outstanding, one below the queue depth
constexpr int kDrainCycles = 200;
constexpr double kOccupancyBudget = 90.0;

// Rounds of --full-queue: a calibration with QUEUE reads at even or odd
// offsets from the start, or a push at the offset of the pop plus a delta.
// A delta of -1 puts the push in the cycle of the pop.
struct RoundKind {
  bool calibrate;
  int value;
};
constexpr RoundKind kRounds[] = {{true, 0},   {true, 1},   {false, -2}, {false, -1}, {false, 0},
                                 {false, 1},  {false, -1}, {false, 0},  {true, 0},   {true, 1}};
constexpr int kRoundCount = sizeof kRounds / sizeof kRounds[0];
constexpr int kRoundJobs = 9;
constexpr int kQueueReads = 24;
constexpr int kRoundGap = 100;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

Bench::Bench(const Options& options, Stimulus& stimulus, VerilatedContext* context)
    : options_(options),
      stimulus_(stimulus),
      dut_(context, options.seed),
      firmware_(apb_),
      scoreboard_(options.show),
      dl_scoreboard_(options.show),
      bound_(stimulus.plans()),
      rng_(options.seed * 0xbf58476d1ce4e5b9ull + 7) {
  watchdog_ = options.watchdog;
  if (!options.watchdog_given) watchdog_ = std::max(watchdog_, engine_quiet_cycles(stimulus.plans()));
  bound_.set_engines(dut_.engines());
}

void Bench::fail(const std::string& text) {
  if (failures_.size() < 20) std::printf("FAIL: cycle %ld: %s\n", dut_.cycle(), text.c_str());
  failures_.push_back(text);
}

// CYCLE
const RxBeat* Bench::stream_beat() {
  while (stream_plan_ < phase_plans_.size() && stimulus_.plans()[phase_plans_[stream_plan_]].beats.empty()) {
    ++stream_plan_;
  }
  if (stream_plan_ >= phase_plans_.size()) return nullptr;
  if (options_.full_queue && round_state_ != RoundState::kDone && stream_plan_ >= round_first_ &&
      (round_start_ < 0 || dut_.cycle() < round_start_)) {
    return nullptr;
  }
  const GroupPlan& plan = stimulus_.plans()[phase_plans_[stream_plan_]];

  // A beat offered since the first cycle after reset stays offered until it
  // is taken, even before the push of its job
  if (hold_first_) return &plan.beats.front();
  if (stream_beat_ == 0 && pushes_done_ < plan.wait_pushes) return nullptr;
  if (idle_ > 0) {
    --idle_;
    return nullptr;
  }
  const RxBeat& beat = plan.beats[stream_beat_];
  if (beat.pause > 0 && !pause_done_) {
    pause_done_ = true;
    idle_ = beat.pause - 1;
    return nullptr;
  }
  return &beat;
}

void Bench::stream_taken() {
  const GroupPlan& plan = stimulus_.plans()[phase_plans_[stream_plan_]];
  if (first_beat_cycle_ < 0) first_beat_cycle_ = dut_.cycle();
  if (hold_first_) {
    std::printf("beat offered from the first cycle after reset taken in cycle %ld after it\n",
                dut_.cycle() - reset_end_);
  }
  hold_first_ = false;

  // A start marker pops its own job and every job skipped ahead of it
  if (stream_beat_ == 0 && plan.push) {
    const auto position = std::find(push_plans_.begin(), push_plans_.end(), plan.index);
    popped_ = static_cast<int>(position - push_plans_.begin()) + 1;
    dump_.start_group(plan.job.seq, plan.index);
    bound_.start_group(plan.job.seq, plan.index);
  }
  ++stream_beat_;
  pause_done_ = false;
  if (stream_beat_ == plan.beats.size()) {
    ++stream_plan_;
    stream_beat_ = 0;
  }
  idle_ = options_.gap > 0 ? static_cast<int>(rng_() % (options_.gap + 1)) : 0;
}

void Bench::push_jobs() {
  if (options_.full_queue && round_state_ != RoundState::kDone) {
    queue_rounds();
    return;
  }
  if (pushing_ || next_push_ >= push_plans_.size()) return;
  if (static_cast<int>(next_push_) - popped_ >= kQueueLimit) return;
  if (refusal_due()) {
    push_refused();
    return;
  }
  push_next_plan(options_.scribble_staging);
}

// A refused job goes ahead of every third job of the plan
bool Bench::refusal_due() const {
  return !options_.refuse_rx.empty() && next_push_ % 3 == 1 && refused_before_ != static_cast<long>(next_push_);
}

// The next job of the plan with more antennas than the build has. Every
// second one also has K = 0, so two causes apply and the lower one (N_RX)
// must be reported. The queue and the sequence number must not change.
void Bench::push_refused() {
  const pra::Job& next = stimulus_.plans()[push_plans_[next_push_]].job;
  pra::Job job = next;
  job.n_rx = options_.refuse_rx[refusals_ % options_.refuse_rx.size()];
  if (refusals_ % 2 == 1) job.k = 0;
  ++refusals_;
  refused_before_ = static_cast<long>(next_push_);
  pushing_ = true;

  const int rx = job.n_rx;
  const bool two_causes = job.k == 0;
  const uint32_t next_seq = next.seq;
  const std::string what = "job of " + std::to_string(rx) + " antennas" + (two_causes ? " and K = 0" : "");
  firmware_.stage(job);
  apb_.read(PRA_REG_JOB_PUSH, [this, what](const ApbResponse& read) {
    const uint32_t expected = PRA_CAUSE_N_RX << PRA_JOB_PUSH_CAUSE_SHIFT;
    if (read.data != expected || !read.error) {
      fail("JOB_PUSH of a " + what + " read " + hex(read.data) + (read.error ? " with" : " without") +
           " PSLVERR, expected " + hex(expected) + " with PSLVERR");
    }
    ++refused_pushes_;
    pushing_ = false;
    progress_cycle_ = dut_.cycle();
  });
  apb_.read(PRA_REG_PUSH_CAUSE, [this, what](const ApbResponse& read) {
    if (read.data != PRA_CAUSE_N_RX || read.error) {
      fail("PUSH_CAUSE read " + hex(read.data) + " after the refused " + what + ", expected " + hex(PRA_CAUSE_N_RX));
    }
  });
  apb_.read(PRA_REG_QUEUE, [this, what, next_seq](const ApbResponse& read) {
    const uint32_t seq = (read.data >> PRA_QUEUE_NEXT_SEQ_SHIFT) & PRA_QUEUE_NEXT_SEQ_MASK;
    if (seq != next_seq || read.error) {
      fail("QUEUE.NEXT_SEQ read " + std::to_string(seq) + " after the refused " + what + ", expected " +
           std::to_string(next_seq));
    }
  });
}

void Bench::push_next_plan(bool scribble) {
  const GroupPlan& plan = stimulus_.plans()[push_plans_[next_push_]];
  pushing_ = true;
  ++next_push_;
  firmware_.push(plan.job, plan.job.seq, [this, scribble]() {
    pushing_ = false;
    ++pushes_done_;
    progress_cycle_ = dut_.cycle();
    if (scribble) scribble_staging();
  });
}

// Random values in every staging register while the job just pushed waits in
// the queue or runs, so the next push must write them all again
void Bench::scribble_staging() {
  const uint32_t registers[] = {PRA_REG_JOB_DIM, PRA_REG_JOB_SEARCH, PRA_REG_JOB_QAM,
                                PRA_REG_JOB_ALPHA, PRA_REG_JOB_N0, PRA_REG_JOB_GAIN};
  for (uint32_t address : registers) apb_.write(address, static_cast<uint32_t>(rng_()));
  firmware_.forget_staging();
  ++scribbles_;
}

// FULL QUEUE ROUNDS
long Bench::records_before(size_t position) const {
  long records = 0;
  for (size_t index = 0; index < position && index < phase_plans_.size(); ++index) {
    records += stimulus_.plans()[phase_plans_[index]].re_count;
  }
  return records;
}

void Bench::queue_rounds() {
  const long cycle = dut_.cycle();
  const size_t fill_end = round_first_ + kRoundJobs - 1;
  switch (round_state_) {
    // Every group before the round has been sent and decoded
    case RoundState::kDrain:
      if (round_ >= kRoundCount || round_first_ + kRoundJobs > push_plans_.size()) {
        round_state_ = RoundState::kDone;
        return;
      }
      if (stream_plan_ < round_first_ || scoreboard_.records() < records_before(round_first_) || pushing_ ||
          !apb_.idle()) {
        round_wait_ = -1;
        return;
      }
      if (round_wait_ < 0) round_wait_ = cycle + kRoundGap;
      if (cycle < round_wait_) return;
      round_state_ = RoundState::kFill;
      return;

    // Eight jobs, then the staging registers of the ninth, and the queue full
    case RoundState::kFill: {
      if (pushing_) return;
      if (next_push_ < fill_end) {
        push_next_plan(false);
        return;
      }
      const GroupPlan& ninth = stimulus_.plans()[push_plans_[fill_end]];
      firmware_.stage(ninth.job);
      const uint32_t expected = PRA_QUEUE_DEPTH | (static_cast<uint32_t>(ninth.job.seq) << PRA_QUEUE_NEXT_SEQ_SHIFT);
      apb_.read(PRA_REG_QUEUE, [this, expected](const ApbResponse& read) {
        if (read.data != expected || read.error) {
          fail("QUEUE read " + hex(read.data) + " with 8 jobs pushed and no start marker sent, expected " + hex(expected));
        }
      });
      round_state_ = RoundState::kArm;
      return;
    }

    case RoundState::kArm:
      if (!apb_.idle()) return;
      round_start_ = cycle + 4;
      time_round();
      round_state_ = RoundState::kTimed;
      return;

    case RoundState::kTimed:
      if (cycle == timed_setup_) {
        if (!apb_.idle()) fail("APB busy in the setup cycle of a timed access");
        const RoundKind kind = kRounds[round_];
        if (kind.calibrate) {
          queue_reads_.clear();
          for (int read = 0; read < kQueueReads; ++read) {
            apb_.read(PRA_REG_QUEUE, [this, read](const ApbResponse& response) {
              queue_reads_.emplace_back(static_cast<int>(dut_.cycle() - 1 - round_start_),
                                        static_cast<int>(response.data & PRA_QUEUE_LEVEL_MASK));
              if (read == kQueueReads - 1) timed_done_ = true;
            });
          }
        } else {
          push_timed(kind.value);
        }
      }
      if (!timed_done_) return;
      timed_done_ = false;
      if (kRounds[round_].calibrate && !calibrate(round_)) {
        round_state_ = RoundState::kDone;
        return;
      }
      round_state_ = RoundState::kRest;
      return;

    // The ninth job, unless its timed push was taken
    case RoundState::kRest:
      if (pushing_) return;
      if (next_push_ < round_first_ + kRoundJobs) {
        push_next_plan(false);
        return;
      }
      round_first_ += kRoundJobs;
      ++round_;
      round_start_ = -1;
      round_state_ = RoundState::kDrain;
      return;

    case RoundState::kDone:
      return;
  }
}

// Sets the setup cycle of the round's first timed access
void Bench::time_round() {
  const RoundKind kind = kRounds[round_];
  const int offset = kind.calibrate ? kind.value : pop_offset_ + kind.value;
  timed_setup_ = round_start_ + offset - 1;
}

// A push whose access phase is offset delta from the first cycle with the
// pop done. The queue is full before that cycle, so the push is refused up
// to the cycle of the pop itself, and QUEUE then shows whether it entered.
void Bench::push_timed(int delta) {
  const size_t position = round_first_ + kRoundJobs - 1;
  const GroupPlan& plan = stimulus_.plans()[push_plans_[position]];
  const int seq = plan.job.seq;
  const bool refuse = delta < 0;
  apb_.read(PRA_REG_JOB_PUSH, [this, delta, seq, refuse](const ApbResponse& read) {
    const int offset = static_cast<int>(dut_.cycle() - 1 - round_start_);
    const bool accepted = (read.data >> PRA_JOB_PUSH_ACCEPTED_SHIFT) & PRA_JOB_PUSH_ACCEPTED_MASK;
    const uint32_t cause = (read.data >> PRA_JOB_PUSH_CAUSE_SHIFT) & PRA_JOB_PUSH_CAUSE_MASK;
    const uint32_t returned = (read.data >> PRA_JOB_PUSH_SEQ_SHIFT) & PRA_JOB_PUSH_SEQ_MASK;
    char text[200];
    std::snprintf(text, sizeof text,
                  "round %d: push at offset %d, pop seen from offset %d: JOB_PUSH read 0x%08x%s, expected %s", round_,
                  offset, pop_offset_, read.data, read.error ? " with PSLVERR" : "",
                  refuse ? "a refusal with cause 10" : "acceptance");
    round_results_.push_back(text);
    const bool good = refuse ? !accepted && read.error && cause == PRA_CAUSE_QUEUE_FULL && returned == 0
                             : accepted && !read.error && cause == 0 && static_cast<int>(returned) == seq;
    if (!good) fail(text);
    refused_pushes_ += !accepted;
    collisions_ += good && delta == -1;
    if (accepted) {
      ++next_push_;
      ++pushes_done_;
      progress_cycle_ = dut_.cycle();
    } else {
      apb_.queue_front({false, PRA_REG_PUSH_CAUSE, 0, 0, [this](const ApbResponse& cause_read) {
                          if (cause_read.data != PRA_CAUSE_QUEUE_FULL) {
                            fail("PUSH_CAUSE read " + hex(cause_read.data) + " after a refused push");
                          }
                        }});
    }

    // Read next, ahead of the cause
    const uint32_t level = PRA_QUEUE_DEPTH - 1 + (accepted ? 1 : 0);
    const uint32_t next = (seq + (accepted ? 1 : 0)) % 16;
    const uint32_t expected = level | (next << PRA_QUEUE_NEXT_SEQ_SHIFT);
    apb_.queue_front({false, PRA_REG_QUEUE, 0, 0, [this, expected](const ApbResponse& queue) {
                        if (queue.data != expected) {
                          fail("QUEUE read " + hex(queue.data) + " after the timed push, expected " + hex(expected));
                        }
                        timed_done_ = true;
                      }});
  });
}

// The reads of one parity place the pop between two offsets. The first two
// calibrations together fix it, and the last two must agree with them.
bool Bench::calibrate(int round) {
  const int parity = kRounds[round].value;
  int first = -1;
  for (const auto& [offset, level] : queue_reads_) {
    if (level == static_cast<int>(PRA_QUEUE_DEPTH)) continue;
    if (level != static_cast<int>(PRA_QUEUE_DEPTH) - 1) {
      fail("round " + std::to_string(round) + ": QUEUE.LEVEL read " + std::to_string(level) + " at offset " +
           std::to_string(offset) + ", expected 8 or 7");
      return false;
    }
    first = offset;
    break;
  }
  if (first < 0) {
    fail("round " + std::to_string(round) + ": no pop within " + std::to_string(2 * kQueueReads) +
         " cycles of the start marker");
    return false;
  }
  const int low = first == parity ? 1 : first - 1;
  round_results_.push_back("round " + std::to_string(round) + ": QUEUE reads at offsets of parity " +
                           std::to_string(parity) + " show the pop first at offset " + std::to_string(first));
  if (parity == 0) {
    pop_low_ = low;
    pop_high_ = first;
    return true;
  }
  const int range_low = std::max(pop_low_, low);
  const int range_high = std::min(pop_high_, first);
  if (range_low != range_high) {
    fail("round " + std::to_string(round) + ": the pop offsets of two calibration rounds disagree, so the push cannot "
         "be timed against it");
    return false;
  }
  if (pop_offset_ >= 0 && pop_offset_ != range_low) {
    fail("pop seen from offset " + std::to_string(range_low) + " in the last calibration, from " +
         std::to_string(pop_offset_) + " in the first");
    return false;
  }
  pop_offset_ = range_low;
  return true;
}

void Bench::sample_engines() {
  stats_ = dut_.stats();
  uint64_t total = 0;
  for (int engine = 0; engine < dut_.engines(); ++engine) {
    const uint64_t count = stats_.vectors[engine];
    if (count != completed_[engine]) {
      if (last_completion_[engine] > 0) {
        worst_interval_[engine] = std::max(worst_interval_[engine], dut_.cycle() - last_completion_[engine]);
      }
      last_completion_[engine] = dut_.cycle();
      completed_[engine] = count;
      progress_cycle_ = dut_.cycle();
    }
    total += count;
  }
  if (done_cycle_ < 0 && phase_vectors_ > 0 && static_cast<long>(total) >= phase_vectors_) done_cycle_ = dut_.cycle();
}

void Bench::step() {
  push_jobs();

  // INPUTS
  dut_.set_apb(apb_.drive());
  const RxBeat* beat = stream_beat();
  dut_.set_rx(beat);
  const bool ready = static_cast<int>(rng_() % 100) >= options_.backpressure;
  dut_.set_llr_ready(ready);
  const bool dl_ready = static_cast<int>(rng_() % 100) >= options_.dl_backpressure;
  dut_.set_dl_ready(dl_ready);
  dut_.settle();

  // OUTPUTS
  const ApbResponse response = dut_.apb();
  const bool taken = beat != nullptr && dut_.rx_ready();
  beats_taken_ += taken;
  beats_refused_ += beat != nullptr && !taken;
  const LlrBeat out = dut_.llr();
  if (held_ && !(out == held_beat_)) fail("m_axis_llr changed or dropped TVALID while TREADY was low");
  held_ = out.valid && !ready;
  held_beat_ = out;
  if (out.valid && ready) {
    scoreboard_.beat(out, dut_.cycle());
    progress_cycle_ = dut_.cycle();
  }
  const DlBeat dl = dut_.dl();
  if (dl_held_ && !(dl == dl_held_beat_)) fail("m_axis_dl changed or dropped TVALID while TREADY was low");
  dl_held_ = dl.valid && !dl_ready;
  dl_held_beat_ = dl;
  if (dl.valid && dl_ready) {
    dl_scoreboard_.beat(dl, dut_.cycle());
    progress_cycle_ = dut_.cycle();
    if (dl_scoreboard_.records() >= phase_precoded_ && dl_scoreboard_.done() && dl_done_cycle_ < 0) {
      dl_done_cycle_ = dut_.cycle();
    }
  }
  const std::array<EnginePorts, kMaxEngines> ports = dut_.engine_ports();
  if (!options_.dump.empty()) dump_.observe(ports, dut_.engines());

  // ADMISSION LIMITS
  // The vectors in the stages are the oldest ones taken and not yet written,
  // and the one after them heads the queue.
  for (int engine = 0; engine < dut_.engines(); ++engine) {
    const int in_stages = ports[engine].in_stages;
    const std::string name = "engine " + std::to_string(engine);
    if (in_stages > kStageLimit) fail(name + " holds more vectors than its limit");
    if (in_stages > bound_.unwritten(engine)) {
      fail(name + " counts " + std::to_string(in_stages) + " vectors in the stages but holds " +
           std::to_string(bound_.unwritten(engine)) + " taken and not written");
    }
    const LatencyBound::Kinds held = bound_.kinds_among(engine, in_stages);
    if (in_stages > kLoopLimit && held.long_vector) {
      fail(name + " holds " + std::to_string(in_stages) + " vectors in the stages with one of more than four layers");
    }
    if (in_stages > kLargeKLimit && held.long_vector && held.large_k) {
      fail(name + " holds " + std::to_string(in_stages) + " vectors in the stages with one of more than four layers" +
           " and one of K above " + std::to_string(kSlotSurvivors));
    }

    const LatencyBound::Kinds next = bound_.kinds_among(engine, in_stages + 1);
    const bool at_loop_limit = in_stages == kLoopLimit && next.long_vector;
    const bool at_large_k_limit = in_stages == kLargeKLimit && next.long_vector && next.large_k;
    stages_full_ += in_stages == kStageLimit && in_stages_[engine] < kStageLimit;
    loop_full_ += at_loop_limit && !at_loop_limit_[engine];
    large_k_full_ += at_large_k_limit && !at_large_k_limit_[engine];
    at_loop_limit_[engine] = at_loop_limit;
    at_large_k_limit_[engine] = at_large_k_limit;
    in_stages_[engine] = in_stages;
  }
  bound_.observe(ports, dut_.cycle());
  if (first_beat_cycle_ >= 0 && done_cycle_ < 0) {
    ++window_cycles_;
    for (int engine = 0; engine < dut_.engines(); ++engine) queue_full_[engine] += !ports[engine].vec_ready;
  }

  // EDGE
  const long apb_before = apb_.completed();
  dut_.tick();
  apb_.edge(response);
  if (apb_.completed() != apb_before) progress_cycle_ = dut_.cycle();
  if (taken) {
    stream_taken();
    progress_cycle_ = dut_.cycle();
  }
  sample_engines();

  if (dut_.context()->gotError()) {
    fail("assertion or $error in the RTL");
    dut_.context()->gotError(false);
    stopped_ = true;  // the design state is no longer trusted
  }
}

void Bench::run_until(const std::function<bool()>& stop) {
  const long limit = 200000 + 400 * options_.vectors;
  while (!stop()) {
    step();
    if (stopped_) return;
    longest_quiet_ = std::max(longest_quiet_, dut_.cycle() - progress_cycle_);
    if (dut_.cycle() - progress_cycle_ > watchdog_) {
      fail("watchdog: no progress for " + std::to_string(watchdog_) + " cycles (" +
           std::to_string(scoreboard_.pending()) + " records and " + std::to_string(dl_scoreboard_.pending()) +
           " downlink REs pending)");
      stopped_ = true;
      return;
    }
    if (dut_.cycle() > limit) {
      fail("cycle limit of " + std::to_string(limit) + " reached");
      stopped_ = true;
      return;
    }
  }
}

// PHASES
// BUILD from reset with no traffic. The run takes its sizes from it, and the
// engines that the model holds must match it. The read is driven here rather
// than through step(), which would start the pushes and the queue rounds.
bool Bench::read_build() {
  reset(false);
  ApbRequest request;
  request.select = true;
  request.address = PRA_REG_BUILD;
  request.strobe = 0;
  dut_.set_apb(request);
  dut_.settle();
  dut_.tick();
  request.enable = true;
  dut_.set_apb(request);
  dut_.settle();
  const ApbResponse read = dut_.apb();
  dut_.tick();
  dut_.set_apb(ApbRequest{});
  if (!read.ready || read.error) {
    fail(std::string("BUILD read ") + (read.ready ? "with PSLVERR" : "with PREADY low"));
    return false;
  }
  build_.value = read.data;
  build_.max_rx = static_cast<int>((read.data >> PRA_BUILD_MAX_RX_SHIFT) & PRA_BUILD_MAX_RX_MASK);
  build_.engines = static_cast<int>((read.data >> PRA_BUILD_ENGINES_SHIFT) & PRA_BUILD_ENGINES_MASK);
  build_.max_layers = static_cast<int>((read.data >> PRA_BUILD_MAX_LAYERS_SHIFT) & PRA_BUILD_MAX_LAYERS_MASK);
  build_.max_k = static_cast<int>((read.data >> PRA_BUILD_MAX_K_SHIFT) & PRA_BUILD_MAX_K_MASK);
  std::printf("build: BUILD %s, %d antennas, %d engines, %d layers, K up to %d\n", hex(build_.value).c_str(),
              build_.max_rx, build_.engines, build_.max_layers, build_.max_k);

  const size_t before = failures_.size();
  if (options_.expect_build >= 0 && build_.value != static_cast<uint32_t>(options_.expect_build)) {
    fail("BUILD read " + hex(build_.value) + ", expected " + hex(static_cast<uint32_t>(options_.expect_build)));
  }
  if ((build_.value >> PRA_BUILD_VARIANT_SHIFT) & PRA_BUILD_VARIANT_MASK) fail("BUILD.VARIANT is not inline");
  if (build_.engines != dut_.engines()) {
    fail("BUILD.ENGINES is " + std::to_string(build_.engines) + " but the model holds " +
         std::to_string(dut_.engines()) + " engines");
  }
  auto within = [this](const char* what, int value, int limit, const char* field_name) {
    if (value > limit) {
      fail(std::string(what) + " " + std::to_string(value) + " is above BUILD." + field_name + " (" +
           std::to_string(limit) + ")");
    }
  };
  if (!options_.dl) within("--rx", options_.rx, build_.max_rx, "MAX_RX");
  if (options_.dl || options_.mix) within("--tx", options_.tx, build_.max_rx, "MAX_RX");
  within("--layers", options_.layers, build_.max_layers, "MAX_LAYERS");
  for (int k : options_.k_list) within("--k", k, build_.max_k, "MAX_K");
  for (int rx : options_.refuse_rx) {
    if (rx <= build_.max_rx) {
      fail("--refuse-rx " + std::to_string(rx) + " is not above BUILD.MAX_RX (" + std::to_string(build_.max_rx) + ")");
    }
  }
  return failures_.size() == before;
}

// The first beat of a phase, from its first group that sends any
const RxBeat* Bench::first_beat(int phase) const {
  for (const GroupPlan& plan : stimulus_.plans()) {
    if (plan.phase == phase && !plan.beats.empty()) return &plan.beats.front();
  }
  return nullptr;
}

// Reset, with an APB access whose access phase falls in the first cycle after
// reset. Its setup phase is driven in the last reset cycle. The access is a
// read of ID, or with --first-write a write of all ones to IRQ_ENABLE. A beat,
// where given, is offered on s_axis_rx from the same cycle.
void Bench::reset(bool setup_phase, const RxBeat* beat) {
  apb_.clear();
  hold_first_ = false;
  taken_in_reset_ = false;
  firmware_.forget_staging();
  scoreboard_.drop_pending();
  dl_scoreboard_.drop_pending();
  dump_.clear();
  bound_.clear();
  held_ = false;
  dl_held_ = false;
  in_stages_.fill(0);
  at_loop_limit_.fill(false);
  at_large_k_limit_.fill(false);
  dut_.set_reset(true);
  dut_.set_rx(nullptr);
  dut_.set_llr_ready(true);
  dut_.set_dl_ready(true);

  ApbRequest setup;
  setup.select = true;
  setup.address = PRA_REG_ID;
  setup.strobe = 0;
  if (!options_.first_write.empty()) {
    setup.write = true;
    setup.address = PRA_REG_IRQ_ENABLE;
    setup.data = ~0u;
    setup.strobe = 0xF;
  }
  for (int cycle = 0; cycle < kResetCycles; ++cycle) {
    dut_.set_apb(cycle == kResetCycles - 1 ? setup : ApbRequest{});
    dut_.settle();
    if (dut_.rx_ready()) fail("s_axis_rx TREADY high in reset");
    if (dut_.apb().ready) fail("PREADY high in reset");
    if (dut_.llr().valid) fail("m_axis_llr TVALID high in reset");
    if (dut_.dl().valid) fail("m_axis_dl TVALID high in reset");
    dut_.tick();
  }

  // First cycle after reset: nothing may be taken
  dut_.set_reset(false);
  reset_end_ = dut_.cycle();
  ApbRequest access = setup;
  access.enable = true;
  dut_.set_apb(access);
  dut_.set_rx(beat);
  dut_.settle();
  if (dut_.rx_ready()) fail("s_axis_rx TREADY high in the first cycle after reset");
  if (dut_.apb().ready) fail("PREADY high in the first cycle after reset");
  if (dut_.llr().valid) fail("m_axis_llr TVALID high in the first cycle after reset");
  if (dut_.dl().valid) fail("m_axis_dl TVALID high in the first cycle after reset");
  dut_.tick();

  // Second cycle: the extended access completes, and the beat can be taken
  dut_.settle();
  taken_in_reset_ = beat != nullptr && dut_.rx_ready();
  const ApbResponse response = dut_.apb();
  if (!response.ready) {
    fail("PREADY low in the second cycle after reset");
  } else if (setup.write && response.error) {
    fail("PSLVERR on the IRQ_ENABLE write after reset");
  } else if (!setup.write && (response.data != PRA_ID_VALUE || response.error)) {
    fail("ID read after reset returned " + hex(response.data));
  }
  dut_.tick();
  dut_.set_apb(ApbRequest{});
  progress_cycle_ = dut_.cycle();
  if (!setup_phase) return;

  apb_.read(PRA_REG_BUILD, [this](const ApbResponse& read) {
    if (read.data != build_.value || read.error) {
      fail("BUILD read " + hex(read.data) + ", and " + hex(build_.value) + " before the run");
    }
  });

  // The write after reset already enabled every bit, and its unused bits must read zero
  if (setup.write) {
    apb_.read(PRA_REG_IRQ_ENABLE, [this](const ApbResponse& read) {
      if (read.data != PRA_ST_ALL || read.error) {
        fail("IRQ_ENABLE read " + hex(read.data) + " after its write in the first cycle after reset, expected " +
             hex(PRA_ST_ALL));
      }
    });
  } else {
    apb_.write(PRA_REG_IRQ_ENABLE, PRA_ST_ALL);
  }
}

void Bench::start_phase(int phase) {
  phase_ = phase;
  phase_plans_.clear();
  push_plans_.clear();
  for (const GroupPlan& plan : stimulus_.plans()) {
    if (plan.phase != phase) continue;
    phase_plans_.push_back(plan.index);
    if (plan.push) push_plans_.push_back(plan.index);
  }
  stream_plan_ = 0;
  stream_beat_ = 0;
  idle_ = 0;
  pause_done_ = false;
  next_push_ = 0;
  pushing_ = false;
  pushes_done_ = 0;
  popped_ = 0;
  first_beat_cycle_ = -1;
  done_cycle_ = -1;
  beats_taken_ = 0;
  beats_refused_ = 0;
  window_cycles_ = 0;
  queue_full_.fill(0);
  completed_.fill(0);
  refused_before_ = -1;
  refused_pushes_ = 0;
  last_completion_.fill(0);
  worst_interval_.fill(0);

  const std::vector<ExpectedRecord> expected = stimulus_.expected(phase);
  phase_vectors_ = static_cast<long>(expected.size());
  scoreboard_.expect(expected);
  const std::vector<ExpectedDl> expected_dl = stimulus_.expected_dl(phase);
  phase_precoded_ = static_cast<long>(expected_dl.size()) + dl_scoreboard_.records();
  dl_done_cycle_ = -1;
  dl_scoreboard_.expect(expected_dl);
}

bool Bench::phase_done() const {
  return stream_plan_ >= phase_plans_.size() && next_push_ >= push_plans_.size() && !pushing_ &&
         scoreboard_.done() && dl_scoreboard_.done() && apb_.idle();
}

void Bench::check_registers(int phase) {
  const StatTotals totals = stimulus_.model_totals(phase);
  const int framing = stimulus_.expected_framing_errors(phase);
  int framing_seq = -1;
  int rank_cases = 0;
  for (const GroupPlan& plan : stimulus_.plans()) {
    if (plan.phase != phase) continue;
    if (plan.framing_errors > 0) framing_seq = plan.job.seq;
    if (plan.rank_case && plan.re_count > 0) {
      ++rank_cases;
      const bool flagged = plan.job.downlink ? plan.precoded.ctx.rank_deficient : plan.group.ctx.rank_deficient;
      if (!flagged) fail("group " + std::to_string(plan.index) + " has two equal columns but the model did not flag it");
    }
  }

  auto expect_count = [this](uint32_t address, const char* name, long expected) {
    apb_.read(address, [this, name, expected](const ApbResponse& read) {
      registers_.push_back(std::string(name) + " " + std::to_string(read.data) + " (expected " +
                           std::to_string(expected) + ")");
      if (read.error || static_cast<long>(read.data) != expected) {
        fail(std::string(name) + " read " + std::to_string(read.data) + ", expected " + std::to_string(expected));
      }
    });
  };
  expect_count(PRA_REG_CNT_VECTORS, "CNT_VECTORS", totals.vectors);
  expect_count(PRA_REG_CNT_FRAMING, "CNT_FRAMING", framing);
  expect_count(PRA_REG_CNT_RANK_DEF, "CNT_RANK_DEF", totals.rank_deficient);
  expect_count(PRA_REG_CNT_RETRY, "CNT_RETRY", totals.retries);
  expect_count(PRA_REG_CNT_FALLBACK, "CNT_FALLBACK", totals.fallbacks);
  expect_count(PRA_REG_CNT_DROPPED, "CNT_DROPPED", totals.dropped);
  expect_count(PRA_REG_CNT_REFUSED, "CNT_REFUSED", refused_pushes_);
  expect_count(PRA_REG_CNT_BUS_ERROR, "CNT_BUS_ERROR", 0);
  if (options_.check_precoded) {
    expect_count(PRA_REG_CNT_PRECODED, "CNT_PRECODED", totals.precoded);
  } else {
    registers_.push_back("CNT_PRECODED not read (--check-precoded not given)");
  }
  if (framing_seq >= 0) expect_count(PRA_REG_FRAMING_SEQ, "FRAMING_SEQ", framing_seq);

  apb_.read(PRA_REG_QUEUE, [this](const ApbResponse& read) {
    if (read.data & PRA_QUEUE_LEVEL_MASK) fail("QUEUE.LEVEL is " + std::to_string(read.data & 0xF) + " after the run");
  });
  apb_.read(PRA_REG_ROB_HWM, [this](const ApbResponse& read) { rob_hwm_ = read.data & PRA_ROB_HWM_MASK; });

  // STATUS against the events, and irq_o against STATUS
  uint32_t status = 0;
  if (framing > 0) status |= PRA_ST_FRAMING_ERROR;
  if (totals.rank_deficient > 0) status |= PRA_ST_RANK_DEFICIENT;
  if (totals.dropped > 0) status |= PRA_ST_PATHS_DROPPED;
  if (totals.retries > 0) status |= PRA_ST_RETRY;
  if (totals.fallbacks > 0) status |= PRA_ST_FALLBACK;
  if (refused_pushes_ > 0) status |= PRA_ST_PUSH_REFUSED;
  apb_.read(PRA_REG_STATUS, [this, status](const ApbResponse& read) {
    registers_.push_back("STATUS " + hex(read.data) + " (expected " + hex(status) + ")");
    if (read.data != status) fail("STATUS read " + hex(read.data) + ", expected " + hex(status));
    if (dut_.irq() != (read.data != 0)) fail("irq_o does not follow STATUS with every bit enabled");
  });
  if (options_.rank_deficient && rank_cases == 0) fail("no rank-deficient group was run");
}

// RESULTS
void Bench::report(int phase) {
  const StatTotals totals = stimulus_.model_totals(phase);
  if (totals.vectors == 0 && totals.precoded > 0) return;
  const long vectors = std::max(1L, totals.vectors);

  std::printf("\nLLR mismatches against the model: %ld (in %ld of %ld records)\n", scoreboard_.mismatches(),
              scoreboard_.mismatched_records(), scoreboard_.records());
  const double bits = std::max(1L, scoreboard_.bits());
  std::printf("hard-decision BER: %.4e (%ld errors in %ld bits), model best leaf %.4e\n",
              scoreboard_.bit_errors() / bits, scoreboard_.bit_errors(), scoreboard_.bits(),
              scoreboard_.model_bit_errors() / bits);

  // THROUGHPUT
  const long window = (done_cycle_ > 0 ? done_cycle_ : dut_.cycle()) - std::max(0L, first_beat_cycle_);
  std::printf("\ncycles per vector per engine (window of %ld cycles from the first input beat to the last vector)\n",
              window);
  std::printf("  engine  vectors  cycles per vector  longest interval  input queue full\n");
  double sum = 0.0;
  double worst = 0.0;
  int active = 0;
  long longest = 0;
  for (int engine = 0; engine < dut_.engines(); ++engine) {
    const uint64_t count = stats_.vectors[engine];
    const double per_vector = count ? static_cast<double>(window) / count : 0.0;
    if (count) {
      sum += per_vector;
      worst = std::max(worst, per_vector);
      ++active;
    }
    longest = std::max(longest, worst_interval_[engine]);
    const double full = window_cycles_ ? 100.0 * queue_full_[engine] / window_cycles_ : 0.0;
    std::printf("  %6d  %7llu  %17.2f  %16ld  %14.1f%%\n", engine, static_cast<unsigned long long>(count),
                per_vector, worst_interval_[engine], full);
  }
  const double average = active ? sum / active : 0.0;
  const double overall = static_cast<double>(window) / vectors;
  std::printf("  average %.2f, worst engine %.2f, longest interval %ld cycles per vector per engine\n", average,
              worst, longest);
  std::printf("  all engines together: %.2f cycles per vector\n", overall);
  std::printf("  input: %ld beats taken, TREADY low in %ld cycles with a beat offered\n", beats_taken_,
              beats_refused_);
  const std::string throughput_miss = throughput_verdict(average, "", options_.max_cycles_per_vector);
  if (!throughput_miss.empty()) fail(throughput_miss);
  std::printf("group size %d: %.2f cycles per vector\n", options_.group, overall);

  if (stats_.has_rob_max_latency) {
    std::printf("\nROB high-water mark: %u (ROB_HWM), largest dispatch-to-write latency %llu cycles\n", rob_hwm_,
                static_cast<unsigned long long>(stats_.rob_max_latency));
  } else {
    std::printf("\nROB high-water mark: %u (ROB_HWM), largest dispatch-to-write latency not in this build\n",
                rob_hwm_);
  }

  // STAGES
  std::printf("\nper stage and vector    survivors         examined          occupancy\n");
  std::printf("  stage                 model     RTL     model     RTL     RTL (bank-cycles, budget %.0f)\n",
              kOccupancyBudget);
  for (int stage = 0; stage < kStages; ++stage) {
    uint64_t survivors = 0;
    uint64_t examined = 0;
    uint64_t occupancy = 0;
    for (int engine = 0; engine < dut_.engines(); ++engine) {
      survivors += stats_.survivors[engine][stage];
      examined += stats_.examined[engine][stage];
      occupancy += stats_.occupancy[engine][stage];
    }
    std::printf("  %5d               %7.2f %7.2f   %7.2f %7.2f   %7.2f\n", stage,
                static_cast<double>(totals.survivors[stage]) / vectors, static_cast<double>(survivors) / vectors,
                static_cast<double>(totals.examined[stage]) / vectors, static_cast<double>(examined) / vectors,
                static_cast<double>(occupancy) / vectors);
  }
  std::printf("model: %ld retries, %ld fallbacks, %ld dropped paths, %ld rank-deficient groups\n", totals.retries,
              totals.fallbacks, totals.dropped, totals.rank_deficient);
}

void Bench::report_downlink(int phase) {
  const StatTotals totals = stimulus_.model_totals(phase);
  if (totals.precoded > 0) {
    std::printf("\ndownlink sample mismatches against the model: %ld (in %ld of %ld REs)\n",
                dl_scoreboard_.mismatches(), dl_scoreboard_.mismatched_records(), dl_scoreboard_.records());
    std::printf("precoder SQNR against double precision: %.2f dB (model %.2f dB), %ld samples at the rails\n",
                dl_scoreboard_.sqnr(), dl_scoreboard_.model_sqnr(), dl_scoreboard_.saturated());
    if (options_.min_sqnr >= 0.0) {
      std::printf("SQNR target %.1f dB: %s\n", options_.min_sqnr,
                  dl_scoreboard_.sqnr() >= options_.min_sqnr ? "PASS" : "MISS");
    }

    // RATE
    int groups = 0;
    for (const GroupPlan& plan : stimulus_.plans()) groups += plan.phase == phase && plan.job.downlink && plan.re_count > 0;
    const long end = dl_done_cycle_ > 0 ? dl_done_cycle_ : dl_scoreboard_.last_cycle();
    const long window = end - std::max(0L, first_beat_cycle_);
    std::printf("downlink rate%s: %.1f cycles per group, %.2f cycles per RE (%d groups, %ld REs, window of %ld cycles "
                "from the first input beat to the last m_axis_dl beat)\n",
                totals.vectors > 0 ? " with uplink groups interleaved" : "",
                static_cast<double>(window) / std::max(1, groups),
                static_cast<double>(window) / std::max(1L, totals.precoded), groups, totals.precoded, window);
    std::printf("model: %ld rank-deficient groups\n", totals.rank_deficient);
  }

  std::printf("\nregisters:\n");
  for (const std::string& line : registers_) std::printf("  %s\n", line.c_str());
}

// Downlink groups and the samples received for them, one JSON line per
// group whose REs all arrived
void Bench::write_downlink_dump() {
  std::FILE* out = std::fopen(options_.dump_dl.c_str(), "w");
  if (out == nullptr) {
    fail("cannot write " + options_.dump_dl);
    return;
  }
  const auto& received = dl_scoreboard_.received();
  int written = 0;
  for (const GroupPlan& plan : stimulus_.plans()) {
    if (!plan.job.downlink || plan.re_count == 0) continue;
    bool complete = true;
    for (int re = 0; re < plan.re_count; ++re) complete = complete && received.count({plan.index, re});
    if (!complete) continue;

    const pra::Job& job = plan.job;
    auto pair = [](const pra::Cplx16& value) {
      return "[" + std::to_string(value.re) + "," + std::to_string(value.im) + "]";
    };
    std::string line = "{\"name\":\"group " + std::to_string(plan.index) + "\",\"job\":{\"n_rx\":" +
                       std::to_string(job.n_rx) + ",\"n_layers\":" + std::to_string(job.n_layers) +
                       ",\"n0\":" + std::to_string(job.n0) + ",\"rank_case\":" + (plan.rank_case ? "true" : "false") +
                       "},\"h\":[";
    for (int layer = 0; layer < job.n_layers; ++layer) {
      line += layer ? ",[" : "[";
      for (int antenna = 0; antenna < job.n_rx; ++antenna) line += (antenna ? "," : "") + pair(plan.h[layer][antenna]);
      line += "]";
    }
    line += "],\"x\":[";
    for (int re = 0; re < plan.re_count; ++re) {
      line += re ? ",[" : "[";
      for (int layer = 0; layer < job.n_layers; ++layer) line += (layer ? "," : "") + pair(plan.x[re][layer]);
      line += "]";
    }
    line += "],\"out\":[";
    for (int re = 0; re < plan.re_count; ++re) {
      const pra::OutputRe& samples = received.at({plan.index, re});
      line += re ? ",[" : "[";
      for (int antenna = 0; antenna < job.n_rx; ++antenna) line += (antenna ? "," : "") + pair(samples[antenna]);
      line += "]";
    }
    line += "]}\n";
    std::fputs(line.c_str(), out);
    ++written;
  }
  std::fclose(out);
  std::printf("downlink groups written to %s: %d\n", options_.dump_dl.c_str(), written);
  if (written == 0) fail("no complete downlink group to write to " + options_.dump_dl);
}

// Every register from reset, with no stream traffic
int Bench::run_register_check() {
  RegisterCheck check(apb_, [this](const std::string& text) { fail(text); }, [this]() { return dut_.irq(); });
  if (options_.expect_build >= 0) check.expect_build(static_cast<uint32_t>(options_.expect_build));
  reset(false);
  check.run(options_.register_map, "inline", [this]() {
    step();
    return !stopped_;
  });
  if (failures_.empty()) {
    std::printf("pra_sim: PASS\n");
    return 0;
  }
  std::printf("pra_sim: FAIL (%zu failures, first: %s)\n", failures_.size(), failures_.front().c_str());
  return 1;
}

int Bench::run() {
  if (!options_.register_map.empty()) return run_register_check();
  const int phases = options_.reset_mid ? 2 : 1;
  if (options_.full_queue && stimulus_.plans().size() < static_cast<size_t>(kRoundCount * kRoundJobs)) {
    fail("--full-queue needs " + std::to_string(kRoundCount * kRoundJobs) + " groups");
    stopped_ = true;
  }
  if (!stopped_ && !read_build()) stopped_ = true;
  for (int phase = 0; phase < phases && !stopped_; ++phase) {
    const RxBeat* beat = options_.first_beat ? first_beat(phase) : nullptr;
    reset(true, beat);
    start_phase(phase);
    if (beat != nullptr) {
      hold_first_ = true;
      if (stream_beat() != beat) fail("the first beat offered after reset is not the first of the phase");
      if (taken_in_reset_) stream_taken();
    }
    if (phase + 1 < phases) {
      // Reset in mid-traffic: halfway through the last group of the phase
      const GroupPlan& last = stimulus_.plans()[phase_plans_.back()];
      const size_t final_plan = phase_plans_.size() - 1;
      run_until([&]() { return stream_plan_ > final_plan || (stream_plan_ == final_plan && stream_beat_ >= last.beats.size() / 2); });
      std::printf("reset in mid-traffic at cycle %ld: %ld records and %ld downlink REs checked, %zu and %zu dropped\n",
                  dut_.cycle(), scoreboard_.records(), dl_scoreboard_.records(), scoreboard_.pending(),
                  dl_scoreboard_.pending());
      continue;
    }
    run_until([this]() { return phase_done(); });
    if (stopped_) break;

    check_registers(phase);
    run_until([this]() { return apb_.idle(); });
    const long drain_end = dut_.cycle() + kDrainCycles;
    run_until([&]() { return dut_.cycle() >= drain_end; });
  }

  if (scoreboard_.mismatches() > 0) fail(std::to_string(scoreboard_.mismatches()) + " LLR mismatches");
  if (scoreboard_.protocol_errors() > 0) fail(std::to_string(scoreboard_.protocol_errors()) + " LLR stream protocol errors");
  if (firmware_.errors() > 0) fail("APB: " + firmware_.first_error());
  if (options_.noise_free && scoreboard_.bit_errors() > 0) fail("bit errors on noise-free vectors");
  if (!stopped_ && !scoreboard_.done()) fail(std::to_string(scoreboard_.pending()) + " records never arrived");
  if (dl_scoreboard_.mismatches() > 0) fail(std::to_string(dl_scoreboard_.mismatches()) + " downlink sample mismatches");
  if (dl_scoreboard_.protocol_errors() > 0) {
    fail(std::to_string(dl_scoreboard_.protocol_errors()) + " m_axis_dl protocol errors");
  }
  if (!stopped_ && !dl_scoreboard_.done()) {
    fail(std::to_string(dl_scoreboard_.pending()) + " downlink REs never arrived");
  }
  if (options_.min_sqnr >= 0.0) {
    if (dl_scoreboard_.records() == 0) {
      fail("no downlink RE was received, so the SQNR is undefined");
    } else if (!(dl_scoreboard_.sqnr() >= options_.min_sqnr)) {
      char text[96];
      std::snprintf(text, sizeof text, "SQNR %.2f dB below the target of %.1f dB", dl_scoreboard_.sqnr(),
                    options_.min_sqnr);
      fail(text);
    }
  }
  if (dl_scoreboard_.saturated() < options_.min_rails) {
    fail(std::to_string(dl_scoreboard_.saturated()) + " downlink samples at the rails, fewer than " +
         std::to_string(options_.min_rails));
  }
  if (!options_.dump_dl.empty()) write_downlink_dump();

  if (!options_.dump.empty()) {
    std::vector<std::string> problems;
    const int written = dump_.write(options_.dump, stimulus_.plans(), problems);
    for (const std::string& problem : problems) fail(problem);
    std::printf("contexts written to %s: %d groups\n", options_.dump.c_str(), written);
  }

  for (const std::string& problem : bound_.problems()) fail("latency bound: " + problem);
  if (scoreboard_.records() > 0 && bound_.checked() == 0) fail("latency bound: no ROB write was seen");
  if (options_.scribble_staging) {
    std::printf("\nstaging registers overwritten with random values after %d pushes\n", scribbles_);
    if (scribbles_ == 0) fail("no staging register was overwritten");
  }
  if (options_.full_queue) {
    std::printf("\nfull queue rounds:\n");
    for (const std::string& line : round_results_) std::printf("  %s\n", line.c_str());
    std::printf("rounds run %d of %d, pushes refused %d, %d of them in the cycle of the pop\n", round_, kRoundCount,
                refused_pushes_, collisions_);
    if (!stopped_ && (round_ < kRoundCount || collisions_ < 2)) {
      fail("full queue rounds unfinished or fewer than two pushes in the cycle of the pop");
    }
  }
  if (bound_.overlaps() < options_.require_overlap) {
    fail("groups started with older vectors on every engine " + std::to_string(bound_.overlaps()) +
         " times, fewer than " + std::to_string(options_.require_overlap));
  }
  if (bound_.retries_beside() < options_.require_retry_overlap) {
    fail(std::to_string(bound_.retries_beside()) + " retries with another vector in the stages, fewer than " +
         std::to_string(options_.require_retry_overlap));
  }
  if (loop_full_ < options_.require_full) {
    fail("engines reached the loop limit " + std::to_string(loop_full_) + " times, fewer than " +
         std::to_string(options_.require_full));
  }
  if (stages_full_ < options_.require_stage_full) {
    fail("engines reached the stage limit " + std::to_string(stages_full_) + " times, fewer than " +
         std::to_string(options_.require_stage_full));
  }

  report(phases - 1);
  report_downlink(phases - 1);
  std::printf("\nstage limit of %d vectors reached %ld times over the engines\n", kStageLimit, stages_full_);
  std::printf("loop limit of %d vectors, with one of more than four layers in the stages or next, reached %ld times\n",
              kLoopLimit, loop_full_);
  std::printf("limit of %d vectors, with one of more than four layers and one of K above %d in the stages or next, "
              "reached %ld times\n",
              kLargeKLimit, kSlotSurvivors, large_k_full_);
  std::printf("watchdog: %ld cycles without progress (%s), longest stretch seen %ld cycles\n", watchdog_,
              options_.watchdog_given ? "given" : "derived from the jobs", longest_quiet_);
  std::printf("groups started with older vectors in flight on every engine: %ld\n", bound_.overlaps());
  std::printf("retries of vectors that never had the stages of their engine to themselves: %ld\n",
              bound_.retries_beside());
  std::printf("latency bound: %ld vectors checked, largest latency %ld cycles, largest latency / bound %.3f\n",
              bound_.checked(), bound_.largest_latency(), bound_.largest_ratio());
  std::printf("               %ld vectors of up to four layers with a longer one reserved behind them,\n"
              "               %ld of them over the bound that charges later vectors only when written first\n",
              bound_.overtaken(), bound_.over_without_rule());
  std::printf("stage bound: largest latency from admission %ld cycles, largest latency / bound %.3f, "
              "most vectors ahead %d\n",
              bound_.stage_largest_latency(), bound_.stage_largest_ratio(), bound_.stage_most_ahead());
  std::printf("\ncycles simulated: %ld\n", dut_.cycle());
  if (failures_.empty()) {
    std::printf("pra_sim: PASS\n");
    return 0;
  }
  std::printf("pra_sim: FAIL (%zu failures, first: %s)\n", failures_.size(), failures_.front().c_str());
  return 1;
}

}  // namespace top
