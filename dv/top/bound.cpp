#include "bound.h"

#include <algorithm>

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

}  // namespace

void LatencyBound::clear() {
  plan_of_seq_.clear();
  for (auto& engine : entries_) engine.clear();
}

void LatencyBound::problem(const std::string& text) {
  if (problems_.size() < 10) problems_.push_back(text);
}

void LatencyBound::allocate(int engine, const EnginePorts& port, long cycle) {
  const int seq = static_cast<int>(field(port.vec.data(), kVecSeqLow, kSeqW));
  const int re = static_cast<int>(field(port.vec.data(), kVecReLow, kReW));
  Entry entry;
  entry.tag = static_cast<int>(field(port.vec.data(), kVecTagLow, kTagW));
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
  }
  for (const Entry& other : entries_[engine]) {
    if (!other.written) entry.older += other.own;
  }

  // A new group counts when every engine still holds a vector of an older one
  if (entry.plan > newest_plan_) {
    newest_plan_ = entry.plan;
    bool everywhere = true;
    for (const auto& list : entries_) {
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

  const long latency = cycle - self->alloc;
  ++checked_;
  over_without_rule_ += self->plan >= 0 && latency > narrow;
  largest_latency_ = std::max(largest_latency_, latency);
  if (self->plan >= 0 && bound > 0) largest_ratio_ = std::max(largest_ratio_, static_cast<double>(latency) / bound);
  const int seq = static_cast<int>(field(&port.llr_low, kRecSeqLow, kSeqW));
  const int re = static_cast<int>(field(&port.llr_low, kRecReLow, kReW));
  if (self->plan >= 0 && (seq != plans_[self->plan].job.seq || re != self->re)) {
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

void LatencyBound::observe(const std::array<EnginePorts, kEngines>& ports, long cycle) {
  for (int engine = 0; engine < kEngines; ++engine) {
    if (ports[engine].llr_valid) write(engine, ports[engine], cycle);
    if (ports[engine].vec_taken) allocate(engine, ports[engine], cycle);
  }
}

}  // namespace top
