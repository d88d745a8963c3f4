#include "bound.h"

#include <algorithm>
#include <functional>

namespace top {

namespace {

// pra_vec_t and pra_llr_rec_t field positions
constexpr int kVecSeqLow = 1;
constexpr int kVecReLow = 5;
constexpr int kVecTagLow = 9;
constexpr int kRecReLow = 1;
constexpr int kRecSeqLow = 5;
constexpr int kRecTagLow = 9;
constexpr int kSeqW = 4;
constexpr int kReW = 4;
constexpr int kTagW = 4;

// Four stages and the LLR unit
constexpr size_t kChainStages = 5;

}  // namespace

void LatencyBound::clear() {
  plan_of_seq_.clear();
  for (auto& engine : entries_) engine.clear();
  writes_.fill(0);
  admitted_.fill(0);
}

void LatencyBound::problem(const std::string& text) {
  if (problems_.size() < 10) problems_.push_back(text);
}

void LatencyBound::allocate(int engine, const EnginePorts& port, long cycle) {
  const int seq = static_cast<int>(field(port.vec.data(), kVecSeqLow, kSeqW));
  const int re = static_cast<int>(field(port.vec.data(), kVecReLow, kReW));
  Entry entry;
  entry.tag = static_cast<int>(field(port.vec.data(), kVecTagLow, kTagW));
  entry.seq = seq;
  entry.re = re;
  entry.alloc = cycle;
  const auto found = plan_of_seq_.find(seq);
  if (found == plan_of_seq_.end() || re >= static_cast<int>(plans_[found->second].detected.size())) {
    problem("engine " + std::to_string(engine) + " took a vector (seq " + std::to_string(seq) + ", RE " +
            std::to_string(re) + ") that no group of the stream holds, so its bound cannot be formed");
  } else {
    entry.plan = found->second;
    entry.own = vector_time(plans_[entry.plan], re, entry.extra);
    entry.long_vector = plans_[entry.plan].job.n_layers > 4;
    entry.large_k = plans_[entry.plan].job.k > kSlotSurvivors;
    const PassTimes times = pass_times(plans_[entry.plan], re);
    entry.passes = times.passes;
    entry.passes.push_back(times.llr);
    for (int depth = 0; depth < plans_[entry.plan].job.n_layers; ++depth) {
      entry.retries += plans_[entry.plan].detected[re].stages[depth].retries;
    }
  }
  for (const Entry& other : entries_[engine]) {
    if (!other.written) entry.older += other.own;
  }

  // A new group counts when every engine still holds a vector of an older one
  if (entry.plan > newest_plan_) {
    newest_plan_ = entry.plan;
    bool everywhere = true;
    for (int other_engine = 0; other_engine < engines_; ++other_engine) {
      const std::deque<Entry>& list = entries_[other_engine];
      everywhere = everywhere && std::any_of(list.begin(), list.end(), [&](const Entry& other) {
                     return !other.written && other.plan >= 0 && other.plan < entry.plan;
                   });
    }
    overlaps_ += everywhere;
  }
  entries_[engine].push_back(entry);
}

void LatencyBound::write(int engine, const EnginePorts& port, long cycle) {
  const int tag = static_cast<int>(field(&port.llr_low, kRecTagLow, kTagW));
  std::deque<Entry>& list = entries_[engine];
  auto self = std::find_if(list.begin(), list.end(), [&](const Entry& e) { return !e.written && e.tag == tag; });
  if (self == list.end()) {
    problem("engine " + std::to_string(engine) + " wrote ROB slot " + std::to_string(tag) + " with no allocation seen");
    return;
  }
  self->written = true;
  self->write = cycle;

  // Later vectors that can hold this one up
  bool later_long = false;
  for (auto later = self + 1; later != list.end(); ++later) later_long = later_long || later->long_vector;
  const bool charge_all = self->long_vector || self->extra || later_long;
  overtaken_ += !self->long_vector && later_long;
  long bound = self->own + self->older;
  long narrow = bound;  // without charging every later vector for a longer one
  for (auto later = self + 1; later != list.end(); ++later) {
    const bool ahead = later->written && later->write < cycle;
    if (charge_all || ahead) bound += later->own;
    if (self->long_vector || self->extra || ahead) narrow += later->own;
  }

  check_stage_bound(engine, *self, self + 1, cycle, charge_all);
  if (self->admitted && !self->alone) retries_beside_ += self->retries;

  const long latency = cycle - self->alloc;
  ++checked_;
  over_without_rule_ += self->plan >= 0 && latency > narrow;
  largest_latency_ = std::max(largest_latency_, latency);
  if (self->plan >= 0 && bound > 0) largest_ratio_ = std::max(largest_ratio_, static_cast<double>(latency) / bound);
  const int seq = static_cast<int>(field(&port.llr_low, kRecSeqLow, kSeqW));
  const int re = static_cast<int>(field(&port.llr_low, kRecReLow, kReW));
  if (self->plan >= 0 && (seq != self->seq || re != self->re)) {
    problem("engine " + std::to_string(engine) + " slot " + std::to_string(tag) + " wrote seq " + std::to_string(seq) +
            " RE " + std::to_string(re) + " into the slot of another vector");
  }
  if (self->plan >= 0 && latency > bound) {
    problem("group " + std::to_string(self->plan) + " RE " + std::to_string(self->re) + " on engine " +
            std::to_string(engine) + ": latency " + std::to_string(latency) + " cycles over its bound of " +
            std::to_string(bound));
  }
  while (!list.empty() && list.front().written) list.pop_front();
}

// in_stages_o counts vectors from admission to record, so the admissions
// made up to the last edge are in_stages_o plus the records written before
// this cycle. Admission is in dispatch order.
void LatencyBound::admit(int engine, int in_stages, long cycle) {
  const long admissions = in_stages + writes_[engine];
  if (admissions < admitted_[engine]) {
    problem("engine " + std::to_string(engine) + " shows " + std::to_string(in_stages) +
            " vectors in the stages, fewer than it admitted and has not written");
    admitted_[engine] = admissions;
    return;
  }
  std::deque<Entry>& list = entries_[engine];
  for (auto entry = list.begin(); entry != list.end() && admitted_[engine] < admissions; ++entry) {
    if (entry->admitted) continue;
    entry->admitted = true;
    entry->admit = cycle - 1;
    for (auto older = list.begin(); older != entry; ++older) {
      if (older->written) continue;
      ++entry->ahead;
      entry->ahead_long += older->long_vector;
      entry->ahead_passes.insert(entry->ahead_passes.end(), older->passes.begin(), older->passes.end());
    }
    ++admitted_[engine];
  }
  if (admitted_[engine] < admissions) {
    problem("engine " + std::to_string(engine) + " shows " + std::to_string(in_stages) +
            " vectors in the stages, more than it was given");
    admitted_[engine] = admissions;
  }
}

// Vectors of up to four layers keep their order in every stage they share,
// so a chain of waits back from the record meets each vector ahead at most
// once and goes back at most four stages further than it goes forward. It
// covers at most N + 5 passes. A longer vector or an extra attempt of v
// breaks the order, and then every pass is charged.
void LatencyBound::check_stage_bound(int engine, const Entry& self, std::deque<Entry>::const_iterator later_begin,
                                     long cycle, bool charge_all) {
  if (self.plan < 0 || !self.admitted) return;
  std::vector<long> passes = self.ahead_passes;
  passes.insert(passes.end(), self.passes.begin(), self.passes.end());
  int ahead = self.ahead;
  bool ordered = !charge_all && self.ahead_long == 0;
  for (auto later = later_begin; later != entries_[engine].end(); ++later) {
    const bool ahead_of_self = later->written && later->write < cycle;
    if (!(ahead_of_self || (charge_all && later->admitted))) continue;
    ++ahead;
    ordered = ordered && !later->long_vector;
    passes.insert(passes.end(), later->passes.begin(), later->passes.end());
  }
  size_t charged = passes.size();
  if (ordered) charged = std::min(charged, static_cast<size_t>(ahead) + kChainStages);
  std::partial_sort(passes.begin(), passes.begin() + static_cast<long>(charged), passes.end(), std::greater<long>());
  long bound = 0;
  for (size_t index = 0; index < charged; ++index) bound += passes[index];

  const long latency = cycle - self.admit;
  stage_largest_latency_ = std::max(stage_largest_latency_, latency);
  stage_most_ahead_ = std::max(stage_most_ahead_, ahead);
  if (bound > 0) stage_largest_ratio_ = std::max(stage_largest_ratio_, static_cast<double>(latency) / bound);
  if (latency > bound) {
    problem("group " + std::to_string(self.plan) + " RE " + std::to_string(self.re) + " on engine " +
            std::to_string(engine) + ": " + std::to_string(latency) + " cycles from admission to record with " +
            std::to_string(ahead) + " vectors ahead, over its stage bound of " + std::to_string(bound));
  }
}

int LatencyBound::unwritten(int engine) const {
  return static_cast<int>(std::count_if(entries_[engine].begin(), entries_[engine].end(),
                                        [](const Entry& entry) { return !entry.written; }));
}

LatencyBound::Kinds LatencyBound::kinds_among(int engine, int count) const {
  Kinds kinds;
  for (const Entry& entry : entries_[engine]) {
    if (count <= 0) break;
    if (entry.written) continue;
    kinds.long_vector = kinds.long_vector || entry.long_vector;
    kinds.large_k = kinds.large_k || entry.large_k;
    --count;
  }
  return kinds;
}

void LatencyBound::observe(const std::array<EnginePorts, kMaxEngines>& ports, long cycle) {
  for (int engine = 0; engine < engines_; ++engine) {
    admit(engine, ports[engine].in_stages, cycle);

    // A retry happens after admission and before the record, so a vector
    // that never has the stages to itself retries beside another one.
    if (ports[engine].in_stages < 2) {
      for (Entry& entry : entries_[engine]) entry.alone = entry.alone || (entry.admitted && !entry.written);
    }

    if (ports[engine].llr_valid) {
      write(engine, ports[engine], cycle);
      ++writes_[engine];
    }
    if (ports[engine].vec_taken) allocate(engine, ports[engine], cycle);
  }
}

}  // namespace top
