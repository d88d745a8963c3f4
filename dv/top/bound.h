#pragma once

#include <array>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "bus.h"
#include "engine_ports.h"
#include "stimulus.h"

namespace top {

// Latency bound of every vector from its ROB allocation to its ROB write
class LatencyBound {
 public:
  explicit LatencyBound(const std::vector<GroupPlan>& plans) : plans_(plans) {}

  void start_group(int seq, int plan) { plan_of_seq_[seq] = plan; }
  void clear();

  // Engines of the build, all of kMaxEngines unless set
  void set_engines(int engines) { engines_ = engines; }
  void observe(const std::array<EnginePorts, kMaxEngines>& ports, long cycle);

  struct Kinds {
    bool long_vector = false;  // more than four layers
    bool large_k = false;      // K above the limit of the survivor slots
  };

  // Vectors of an engine taken and not yet written, and the kinds among the
  // oldest count of them. Admission is in order, so the oldest ones are those
  // in the stages.
  int unwritten(int engine) const;
  Kinds kinds_among(int engine, int count) const;

  long checked() const { return checked_; }
  long stage_largest_latency() const { return stage_largest_latency_; }
  double stage_largest_ratio() const { return stage_largest_ratio_; }
  int stage_most_ahead() const { return stage_most_ahead_; }
  long overtaken() const { return overtaken_; }
  long over_without_rule() const { return over_without_rule_; }
  long largest_latency() const { return largest_latency_; }
  long overlaps() const { return overlaps_; }
  long retries_beside() const { return retries_beside_; }
  double largest_ratio() const { return largest_ratio_; }
  const std::vector<std::string>& problems() const { return problems_; }

 private:
  struct Entry {
    int tag = 0;
    int seq = 0;
    int plan = -1;
    int re = 0;
    long alloc = 0;
    long own = 0;      // T(v)
    long older = 0;    // sum of T over older vectors not written at allocation
    bool long_vector = false;
    bool large_k = false;
    bool extra = false;
    int retries = 0;     // of the model, over its depths
    bool alone = false;  // no other vector in the stages in some cycle of its stay
    bool written = false;
    long write = 0;
    std::vector<long> passes;  // each stage pass and the LLR unit
    bool admitted = false;
    long admit = 0;
    int ahead = 0;                   // older vectors in the stages at admission
    int ahead_long = 0;              // those of more than four layers
    std::vector<long> ahead_passes;  // their passes
  };

  void allocate(int engine, const EnginePorts& port, long cycle);
  void write(int engine, const EnginePorts& port, long cycle);
  void admit(int engine, int in_stages, long cycle);
  void check_stage_bound(int engine, const Entry& self, std::deque<Entry>::const_iterator later_begin, long cycle,
                         bool charge_all);
  void problem(const std::string& text);

  const std::vector<GroupPlan>& plans_;
  std::map<int, int> plan_of_seq_;
  int engines_ = kMaxEngines;
  std::array<std::deque<Entry>, kMaxEngines> entries_;
  std::array<long, kMaxEngines> writes_{};    // records written in earlier cycles
  std::array<long, kMaxEngines> admitted_{};  // vectors admitted so far
  long stage_largest_latency_ = 0;
  double stage_largest_ratio_ = 0.0;
  int stage_most_ahead_ = 0;
  long checked_ = 0;
  long overtaken_ = 0;  // short vectors with a longer one reserved in their window
  long over_without_rule_ = 0;  // vectors only the longer-vector rule keeps within bound
  long largest_latency_ = 0;
  int newest_plan_ = -1;
  long overlaps_ = 0;  // groups whose first vector met older vectors on every engine
  long retries_beside_ = 0;  // retries of vectors never alone in the stages
  double largest_ratio_ = 0.0;
  std::vector<std::string> problems_;
};

}  // namespace top
