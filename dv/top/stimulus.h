#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <vector>

#include "options.h"
#include "pra_detect_model.h"
#include "pra_group_model.h"
#include "pra_precode_model.h"

namespace top {

constexpr int kLanes = 32;

struct RxBeat {
  std::array<uint32_t, kLanes> lanes{};  // I low, Q high
  bool start = false;
  int seq = 0;
  bool last = false;
  int pause = 0;  // idle cycles before this beat
};

struct ExpectedRecord {
  int group = 0;
  int re = 0;
  bool last = false;
  std::vector<int8_t> llr;
  std::vector<uint8_t> sent;   // transmitted bits
  std::vector<uint8_t> model;  // model hard decisions
};

struct ExpectedDl {
  int group = 0;
  int re = 0;
  int n_rx = 0;
  bool last = false;
  pra::OutputRe samples{};
  std::vector<pra::CplxD> reference;  // double precision, sample units
};

// One entry of the stream: a group as sent, with the job it was pushed with
struct GroupPlan {
  int index = 0;          // position in the plan
  int phase = 0;          // 0 before a mid-traffic reset or ring restart, 1 after it
  bool push = true;       // firmware pushes a job for it
  int wait_pushes = 0;    // pushes of its phase done before its first beat
  pra::Job job;
  pra::ChannelCols h;
  pra::Samples y;
  pra::Symbols x;  // downlink groups
  std::vector<std::vector<uint8_t>> sent;  // per RE
  Scenario scenario = Scenario::kNone;
  bool slow = false;
  bool resend = false;    // repeats an earlier group's number, no job
  bool rank_case = false;

  std::vector<RxBeat> beats;  // as they go on the wire
  int re_count = 0;           // complete REs the framer keeps
  int framing_errors = 0;

  pra::GroupResult group;
  std::vector<pra::DetectResult> detected;
  pra::PrecodeResult precoded;
  pra::PrecodeReference reference;
};

struct StatTotals {
  std::array<long, 4> survivors{};  // by stage
  std::array<long, 4> examined{};
  long retries = 0;
  long fallbacks = 0;
  long dropped = 0;
  long vectors = 0;
  long rank_deficient = 0;
  long precoded = 0;  // downlink REs
};

// Adds the model statistics of the first res REs of a group
void add_totals(StatTotals& totals, const GroupPlan& plan, int res);

class Stimulus {
 public:
  explicit Stimulus(const Options& options);

  std::vector<GroupPlan>& plans() { return plans_; }
  double input_scale() const { return input_scale_; }
  uint32_t n0_raw() const { return n0_raw_; }
  uint16_t alpha_raw() const { return alpha_raw_; }
  double symbol_scale() const { return symbol_scale_; }
  uint32_t dl_n0_raw() const { return dl_n0_raw_; }

  // Expected records of one phase, in stream order
  std::vector<ExpectedRecord> expected(int phase) const;
  std::vector<ExpectedDl> expected_dl(int phase) const;
  StatTotals model_totals(int phase) const;
  int expected_framing_errors(int phase) const;

 private:
  void make_group(GroupPlan& plan, std::mt19937_64& rng);
  void make_downlink_group(GroupPlan& plan, std::mt19937_64& rng);
  void frame(GroupPlan& plan, std::mt19937_64& rng);
  void run_model(GroupPlan& plan);

  Options options_;
  double input_scale_ = 0.5;
  double dl_scale_ = 0.5;      // channel scale of downlink groups
  double symbol_scale_ = 0.5;  // RMS of a downlink symbol lane
  uint32_t dl_n0_raw_ = 0;
  uint32_t n0_raw_ = 0;
  uint16_t alpha_raw_ = 64;
  std::vector<GroupPlan> plans_;
};

int stage_of_depth(int depth, int layers);

// T(v) of the engine note's latency bound, from the model's counts per depth.
// extra is set when a depth took more than one attempt.
long vector_time(const GroupPlan& plan, int re, bool& extra);

// Time of one vector in each stage pass and in the LLR unit, with the walk
// of each attempt taken from its busiest PS block
struct PassTimes {
  std::vector<long> passes;  // by depth
  long llr = 0;
};
PassTimes pass_times(const GroupPlan& plan, int re);

// Longest stretch without a record that an engine can show for these plans:
// the largest T(v) times the vectors that can sit in the stages together
long engine_quiet_cycles(const std::vector<GroupPlan>& plans);

}  // namespace top
