#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../coverage/coverage_write.h"
#include "../../wide_bits.h"
#include "../../../model/pra_detect_model.h"
#include "../../../model/pra_group_model.h"
#include "Vtb_pra_engine.h"
#include "verilated.h"

using namespace pra;

namespace {

constexpr long kWatchdogCycles = 3000000;
constexpr long kStallCycles = 20000;  // cycles without a vector taken or a record
constexpr int kRequesters = 5;
constexpr int kStages = 4;
constexpr int kSlots = 4;
constexpr int kTags = 16;
constexpr int kMaxInStages = 11;  // Cfg.engine_max_vectors
constexpr int kLoopVectors = 7;  // Cfg.engine_loop_vectors
constexpr int kSettleCycles = 200;

VerilatedContext* context = nullptr;
std::unique_ptr<Vtb_pra_engine> top;
std::mt19937_64 rng;
std::mt19937_64 timing;  // stalls and grants, kept apart so that the stimulus does not depend on them
long cycle = 0;
long checks = 0;
std::string phase = "start";

[[noreturn]] void fail(const std::string& what) {
  std::printf("tb_pra_engine: FAIL in phase '%s' at cycle %ld\n  %s\n", phase.c_str(), cycle, what.c_str());
  top->final();
  top.reset();
  std::exit(1);
}

void check(bool condition, const std::string& what) {
  ++checks;
  if (!condition) fail(what);
}

int random_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
double uniform(double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); }
bool chance(double p) { return uniform(0.0, 1.0) < p; }
bool timing_chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(timing) < p; }
int timing_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(timing); }

uint64_t field(int64_t value, int width) { return static_cast<uint64_t>(value) & ((uint64_t{1} << width) - 1); }

int stage_of_depth(int depth, int layers) {
  const int entry = layers <= 4 ? 4 - layers : 8 - layers;
  return (entry + depth) % kStages;
}

// STIMULUS
struct GroupSpec {
  int rx = 64;
  int layers = 4;
  std::vector<Qam> qam{Qam::k64};  // by layer, the last entry repeats
  int k = 32;
  int segments = 16;
  double alpha = 0.25;
  double esn0 = 20.0;
  bool noise_free = false;
  bool mmse = false;
  Fill fill = Fill::kClamped;
  int size = 16;
};

struct Group {
  int index = 0;
  Context ctx;
  std::vector<Vector> vectors;
  std::vector<DetectResult> detected;
  std::vector<std::vector<uint8_t>> sent;  // transmitted bits per RE, in record order
  bool noise_free = false;
  int slot = -1;
  size_t next = 0;  // next vector to offer
};

struct Totals {
  long retries = 0;
  long fallbacks = 0;
  long dropped = 0;
  long vectors = 0;
  std::array<long, kStages> survivors{};
  std::array<long, kStages> examined{};
};

int groups_made = 0;

int16_t quantize(double value) {
  const long raw = std::lround(value * 32768.0);
  return static_cast<int16_t>(std::clamp(raw, -32768L, 32767L));
}

Group make_group(const GroupSpec& spec) {
  using Complex = std::complex<double>;
  std::normal_distribution<double> normal(0.0, 1.0);
  Group group;
  group.index = groups_made++;
  group.noise_free = spec.noise_free;

  // Same input scaling as the top-level harness
  const double scale = 0.5 * std::min(1.0, std::sqrt(static_cast<double>(spec.rx) / (16.0 * spec.layers)));
  const double n0 = std::pow(10.0, -spec.esn0 / 10.0);
  Job job;
  job.seq = static_cast<uint8_t>(group.index % 16);
  job.n_rx = spec.rx;
  job.n_layers = spec.layers;
  for (int layer = 0; layer < kMaxLayers; ++layer) {
    job.qam[layer] = spec.qam[std::min<size_t>(layer, spec.qam.size() - 1)];
  }
  job.k = spec.k;
  job.segments = spec.segments;
  job.alpha = static_cast<uint16_t>(std::clamp(std::lround(spec.alpha * 256.0), 1L, 65535L));
  job.n0 = static_cast<uint32_t>(std::clamp(std::round(n0 * scale * scale * 4294967296.0), 1.0, 4294967295.0));
  job.gain = 4096;
  job.group_size = spec.size;
  job.mmse = spec.mmse;
  job.fill = spec.fill;

  // Channel CN(0, 1/N_r), unit-energy symbols, noise of variance N0
  const double h_sigma = std::sqrt(0.5 / spec.rx);
  std::vector<std::vector<Complex>> h(spec.layers, std::vector<Complex>(spec.rx));
  for (auto& column : h) {
    for (auto& tap : column) tap = Complex(normal(rng), normal(rng)) * h_sigma;
  }
  ChannelCols columns(spec.layers, std::vector<Cplx16>(spec.rx));
  for (int layer = 0; layer < spec.layers; ++layer) {
    for (int antenna = 0; antenna < spec.rx; ++antenna) {
      const Complex tap = h[layer][antenna] * scale;
      columns[layer][antenna] = {quantize(tap.real()), quantize(tap.imag())};
    }
  }
  const double noise_sigma = spec.noise_free ? 0.0 : std::sqrt(0.5 * n0);
  Samples samples(spec.size, std::vector<Cplx16>(spec.rx));
  group.sent.assign(spec.size, {});
  for (int re = 0; re < spec.size; ++re) {
    std::vector<Complex> x(spec.layers);
    for (int layer = 0; layer < spec.layers; ++layer) {
      const Qam qam = job.qam[layer];
      const uint32_t word = static_cast<uint32_t>(rng() & ((1u << qam_bits(qam)) - 1));
      for (int bit = 0; bit < qam_bits(qam); ++bit) group.sent[re].push_back((word >> bit) & 1);
      const Point symbol = qam_map(qam, word);
      x[layer] = Complex(symbol.i, symbol.q) * qam_scale(qam);
    }
    for (int antenna = 0; antenna < spec.rx; ++antenna) {
      Complex sum(normal(rng) * noise_sigma, normal(rng) * noise_sigma);
      for (int layer = 0; layer < spec.layers; ++layer) sum += h[layer][antenna] * x[layer];
      samples[re][antenna] = {quantize(sum.real() * scale), quantize(sum.imag() * scale)};
    }
  }

  const GroupResult result = group_model(job, columns, samples);
  if (!result.loaded || static_cast<int>(result.vectors.size()) != spec.size) {
    fail("group model did not load group " + std::to_string(group.index));
  }
  group.ctx = result.ctx;
  group.vectors = result.vectors;
  for (const Vector& vector : group.vectors) group.detected.push_back(detect(group.ctx, vector));
  return group;
}

// Survivors that enter a depth, following the model's tree search
std::vector<Path> survivors_entering(const Context& ctx, const Vector& vec, int target) {
  uint32_t radius = ctx.radius;
  uint32_t step = ctx.seg_step;
  std::vector<Path> survivors(1);
  std::array<Sorter, kPsBlocks> banks;
  for (int depth = 0; depth < target; ++depth) {
    StageVec stage = stage_vec(ctx, vec, depth, radius);
    stage.root = depth == 0;
    ExtendResult extended = extend_attempt(stage, survivors);
    if (extended.passed == 0) {
      radius = sat_metric(uint64_t{radius} * 2);
      step = sat_metric(uint64_t{step} * 2);
      stage.radius = radius;
      extended = extend_attempt(stage, survivors);
      if (extended.passed == 0) return {};
    }
    for (int block = 0; block < kPsBlocks; ++block) {
      banks[block].clear();
      banks[block].configure({false, radius, step, ctx.job.segments});
      for (const Path& child : extended.children[block]) banks[block].place(child);
    }
    survivors = fetch_paths(banks, ctx.job.k);
  }
  return survivors;
}

// Pushes z of one depth away from the lattice by a growing offset until the
// model shows the wanted behaviour. Returns false when no offset did.
bool craft_vector(Group& group, size_t re, const std::vector<int>& depths,
                  const std::function<bool(const Vector&, const DetectResult&)>& wanted) {
  const Vector original = group.vectors[re];
  for (int attempt = 0; attempt < 60; ++attempt) {
    Vector vector = original;
    for (int depth : depths) {
      const int64_t ltt = group.ctx.l[depth][depth].re >> 3;  // s1.22 to s4.19
      const double offset = uniform(0.5, 1.0 + attempt * 0.5);
      const double angle = uniform(0.0, 6.283185307179586);
      const int64_t limit = (int64_t{1} << 23) - 1;
      const int64_t shift_re = std::llround(ltt * offset * std::cos(angle));
      const int64_t shift_im = std::llround(ltt * offset * std::sin(angle));
      vector.z[depth].re = std::clamp<int64_t>(vector.z[depth].re + shift_re, -limit, limit);
      vector.z[depth].im = std::clamp<int64_t>(vector.z[depth].im + shift_im, -limit, limit);
    }
    const DetectResult result = detect(group.ctx, vector);
    if (wanted(vector, result)) {
      group.vectors[re] = vector;
      group.detected[re] = result;
      return true;
    }
  }
  return false;
}

// CONTEXT STORE AND ENGINE STATE
struct Slot {
  int count = 0;
  int group = -1;
  long releases = 0;
  long dispatched = 0;
};

struct Pending {
  long due = 0;
  int requester = 0;
  int group = 0;  // slot contents at the grant
  int depth = 0;
};

struct InFlight {
  int group = 0;
  int re = 0;
  int slot = 0;
};

std::vector<Group> groups;
std::deque<int> feed;  // groups still to offer, in order
std::array<Slot, kSlots> slots;
std::deque<Pending> pending;
std::map<int, InFlight> in_flight;  // by tag
std::vector<int> free_tags;
Totals expected;
Totals events;
long records = 0;
long records_phase = 0;
long last_progress = 0;
int max_in_stages = 0;
int vec_gap = 0;

double gap_probability = 0.0;
int gap_max = 0;
double grant_probability = 1.0;

void clear_state() {
  feed.clear();
  slots = {};
  pending.clear();
  in_flight.clear();
  free_tags.clear();
  for (int tag = 0; tag < kTags; ++tag) free_tags.push_back(tag);
  expected = {};
  events = {};
  vec_gap = 0;
}

void load_slots() {
  for (int index : feed) {
    Group& group = groups[index];
    if (group.slot >= 0) continue;
    int chosen = -1;
    for (int slot = 0; slot < kSlots && chosen < 0; ++slot) {
      if (slots[slot].count == 0) chosen = slot;
    }
    if (chosen < 0) return;
    slots[chosen].count = static_cast<int>(group.vectors.size());
    slots[chosen].group = index;
    group.slot = chosen;
  }
}

void drive_rsp() {
  top->ctx_rsp_valid_i = 0;
  if (pending.empty() || pending.front().due != cycle) return;
  const Pending answer = pending.front();
  pending.pop_front();
  const Context& ctx = groups[answer.group].ctx;
  const Job& job = ctx.job;
  top->ctx_rsp_valid_i = 1u << answer.requester;
  top->rsp_seq_i = job.seq;
  top->rsp_n_rx_i = job.n_rx;
  top->rsp_n_layers_i = job.n_layers;
  uint32_t qam = 0;
  for (int layer = 0; layer < kMaxLayers; ++layer) qam |= static_cast<uint32_t>(job.qam[layer]) << (2 * layer);
  top->rsp_job_qam_i = qam;
  top->rsp_k_i = job.k;
  top->rsp_segments_i = job.segments;
  top->rsp_alpha_i = job.alpha;
  top->rsp_n0_i = job.n0;
  top->rsp_gain_i = job.gain;
  top->rsp_group_size_i = job.group_size;
  top->rsp_mmse_i = job.mmse;
  top->rsp_fill_i = static_cast<int>(job.fill);
  top->rsp_exp_i = field(ctx.exp, 6);
  top->rsp_rank_deficient_i = ctx.rank_deficient;
  uint32_t perm = 0;
  for (int depth = 0; depth < kMaxLayers; ++depth) perm |= static_cast<uint32_t>(ctx.perm[depth] & 7) << (3 * depth);
  top->rsp_perm_i = perm;
  top->rsp_radius_i = ctx.radius;
  top->rsp_seg_step_i = ctx.seg_step;
  top->rsp_scale_mant_i = ctx.scale_mant;
  top->rsp_scale_exp_i = field(ctx.scale_exp, 8);
  for (int depth = 0; depth < kMaxLayers; ++depth) {
    tb::put_bits(top->rsp_bias_i, 24 * depth, 24, ctx.bias[depth]);
    const bool stored = depth <= answer.depth;
    tb::put_bits(top->rsp_row_re_i, 24 * depth, 24, stored ? field(ctx.l[answer.depth][depth].re, 24) : 0);
    tb::put_bits(top->rsp_row_im_i, 24 * depth, 24, stored ? field(ctx.l[answer.depth][depth].im, 24) : 0);
  }
  top->rsp_qam_i = static_cast<int>(job.qam[ctx.perm[answer.depth]]);
}

// Offers the next vector of the oldest loaded group, holding it until taken
bool drive_vec() {
  top->vec_valid_i = 0;
  if (vec_gap > 0 || feed.empty() || free_tags.empty()) return false;
  const Group& group = groups[feed.front()];
  if (group.slot < 0) return false;
  const Vector& vector = group.vectors[group.next];
  top->vec_valid_i = 1;
  for (int depth = 0; depth < kMaxLayers; ++depth) {
    tb::put_bits(top->vec_z_re_i, 24 * depth, 24, field(vector.z[depth].re, 24));
    tb::put_bits(top->vec_z_im_i, 24 * depth, 24, field(vector.z[depth].im, 24));
  }
  top->vec_n_layers_i = group.ctx.job.n_layers;
  top->vec_k_i = group.ctx.job.k;
  top->vec_slot_i = group.slot;
  top->vec_tag_i = free_tags.front();
  top->vec_re_i = vector.re;
  top->vec_seq_i = group.ctx.job.seq;
  top->vec_last_i = vector.last;
  return true;
}

void add_totals(const Group& group, const DetectResult& result) {
  const int layers = group.ctx.job.n_layers;
  for (int depth = 0; depth < layers; ++depth) {
    const StageStats& stats = result.stages[depth];
    const int stage = stage_of_depth(depth, layers);
    expected.survivors[stage] += stats.fetched;
    expected.examined[stage] += stats.examined;
    expected.retries += stats.retries;
    expected.fallbacks += stats.fallbacks;
    expected.dropped += stats.dropped;
  }
  ++expected.vectors;
}

std::string llr_text(const std::vector<int8_t>& llr) {
  std::string text;
  for (size_t bit = 0; bit < llr.size(); ++bit) text += (bit ? " " : "") + std::to_string(llr[bit]);
  return text;
}

void collect_record() {
  const int tag = top->llr_tag_o;
  const auto found = in_flight.find(tag);
  if (found == in_flight.end()) fail("LLR record with tag " + std::to_string(tag) + " that no vector in flight holds");
  const InFlight entry = found->second;
  const Group& group = groups[entry.group];
  const DetectResult& model = group.detected[entry.re];
  const Job& job = group.ctx.job;
  const std::vector<int8_t>& want = model.llr.record.llr;
  std::vector<int8_t> seen(static_cast<int>(top->llr_n_bits_o));
  for (size_t bit = 0; bit < seen.size() && bit < 64; ++bit) {
    seen[bit] = static_cast<int8_t>(tb::get_bits(top->llr_o, 8 * bit, 8));
  }

  int attempts = 0;
  for (int depth = 0; depth < job.n_layers; ++depth) {
    attempts += model.stages[depth].retries + model.stages[depth].fallbacks;
  }
  char where[200];
  std::snprintf(where, sizeof where, "group %d RE %d (%d layers, K %d, l %d, alpha_raw %u, mmse %d, fill %d, tag %d)",
                group.index, entry.re, job.n_layers, job.k, job.segments, job.alpha, job.mmse,
                static_cast<int>(job.fill), tag);

  check(seen == want, std::string(where) + ": LLRs expected [" + llr_text(want) + "], seen [" + llr_text(seen) + "]" +
                          " (model: " + std::to_string(attempts) + " extra attempts, final radius " +
                          std::to_string(model.radius) + ", best leaf metric " +
                          std::to_string(model.llr.best.metric) + ")");
  check(top->llr_seq_o == job.seq && static_cast<int>(top->llr_re_o) == entry.re &&
            static_cast<bool>(top->llr_last_o) == group.vectors[entry.re].last,
        std::string(where) + ": record fields seq " + std::to_string(top->llr_seq_o) + " re " +
            std::to_string(top->llr_re_o) + " last " + std::to_string(top->llr_last_o));
  check(static_cast<int>(top->info_k_o) == job.k && static_cast<int>(top->info_segments_o) == job.segments &&
            static_cast<int>(top->info_n_layers_o) == job.n_layers &&
            static_cast<int>(top->info_attempts_o) == attempts,
        std::string(where) + ": info expected k " + std::to_string(job.k) + " segments " +
            std::to_string(job.segments) + " layers " + std::to_string(job.n_layers) + " attempts " +
            std::to_string(attempts) + ", seen " + std::to_string(top->info_k_o) + " " +
            std::to_string(top->info_segments_o) + " " + std::to_string(top->info_n_layers_o) + " " +
            std::to_string(top->info_attempts_o));

  // Every LLR sign must follow the model's best leaf
  const std::vector<uint8_t>& hard = model.llr.hard_bits;
  for (size_t bit = 0; bit < seen.size() && bit < hard.size(); ++bit) {
    const bool agrees = hard[bit] ? seen[bit] <= 0 : seen[bit] >= 0;
    check(agrees, std::string(where) + ": LLR " + std::to_string(bit) + " = " + std::to_string(seen[bit]) +
                      " against best-leaf bit " + std::to_string(hard[bit]));
  }

  // Without noise the signs must give the transmitted bits
  if (group.noise_free) {
    const std::vector<uint8_t>& sent = group.sent[entry.re];
    for (size_t bit = 0; bit < seen.size() && bit < sent.size(); ++bit) {
      const bool right = sent[bit] ? seen[bit] < 0 : seen[bit] > 0;
      check(right, std::string(where) + ": noise-free LLR " + std::to_string(bit) + " = " +
                       std::to_string(seen[bit]) + " against sent bit " + std::to_string(sent[bit]));
    }
  }

  in_flight.erase(found);
  free_tags.push_back(tag);
  ++records;
  ++records_phase;
  last_progress = cycle;
}

void step(bool first_after_reset = false) {
  if (cycle >= kWatchdogCycles) fail("watchdog: cycle limit reached");
  if ((!feed.empty() || !in_flight.empty()) && cycle - last_progress > kStallCycles) {
    fail("watchdog: no progress for " + std::to_string(kStallCycles) + " cycles with " +
         std::to_string(in_flight.size()) + " vectors in flight, in_stages_o " + std::to_string(top->in_stages_o));
  }
  top->clk_i = 0;
  const bool offered = drive_vec();
  drive_rsp();
  top->ctx_req_ready_i = 0;
  top->eval();

  // One grant a cycle, to a random requester
  const uint32_t requests = top->ctx_req_valid_o;
  if (requests && timing_chance(grant_probability)) {
    std::vector<int> waiting;
    for (int requester = 0; requester < kRequesters; ++requester) {
      if ((requests >> requester) & 1) waiting.push_back(requester);
    }
    top->ctx_req_ready_i = 1u << waiting[timing_int(0, static_cast<int>(waiting.size()) - 1)];
    top->eval();
  }

  if (first_after_reset) {
    check(offered, "no vector offered in the first cycle after reset");
    check(!top->vec_ready_o, "vec_ready_o high in the first cycle after reset");
  }

  // Vector taken
  if (offered && top->vec_ready_o) {
    Group& group = groups[feed.front()];
    const int tag = free_tags.front();
    free_tags.erase(free_tags.begin());
    in_flight[tag] = {group.index, static_cast<int>(group.next), group.slot};
    add_totals(group, group.detected[group.next]);
    ++slots[group.slot].dispatched;
    last_progress = cycle;
    if (++group.next == group.vectors.size()) feed.pop_front();
    if (gap_max > 0 && timing_chance(gap_probability)) vec_gap = timing_int(1, gap_max);
  } else if (vec_gap > 0) {
    --vec_gap;
  }

  // Grant, checked against the slot as it stands before this cycle's release
  const uint32_t granted = top->ctx_req_valid_o & top->ctx_req_ready_i;
  for (int requester = 0; requester < kRequesters; ++requester) {
    if (!((granted >> requester) & 1)) continue;
    const int slot = static_cast<int>((top->ctx_req_slot_o >> (2 * requester)) & 3);
    const int depth = static_cast<int>((top->ctx_req_depth_o >> (3 * requester)) & 7);
    check(slots[slot].count > 0, "requester " + std::to_string(requester) + " read free slot " + std::to_string(slot));
    const int layers = groups[slots[slot].group].ctx.job.n_layers;
    if (requester < kStages) {
      check(depth < layers && stage_of_depth(depth, layers) == requester,
            "stage " + std::to_string(requester) + " read depth " + std::to_string(depth) + " of a " +
                std::to_string(layers) + "-layer group in slot " + std::to_string(slot));
    }
    pending.push_back({cycle + 2, requester, slots[slot].group, depth});
  }

  // Release
  if (top->ctx_release_valid_o) {
    Slot& slot = slots[top->ctx_release_slot_o];
    check(slot.count > 0, "release of free slot " + std::to_string(top->ctx_release_slot_o));
    --slot.count;
    ++slot.releases;
  }

  if (top->llr_valid_o) collect_record();

  // Events and stage count
  check(!top->event_other_o, "engine raised a rank, framing or bus event");
  events.vectors += top->event_vector_done_o;
  events.retries += top->event_retry_o;
  events.fallbacks += top->event_fallback_o;
  events.dropped += top->event_paths_dropped_o;
  const int in_stages = static_cast<int>(top->in_stages_o);
  check(in_stages <= kMaxInStages, "in_stages_o is " + std::to_string(in_stages));
  max_in_stages = std::max(max_in_stages, in_stages);

  top->clk_i = 1;
  top->eval();
  ++cycle;

  // Slots freed this cycle can be loaded from the next one
  load_slots();
}

void reset(int cycles) {
  top->rst_ni = 0;
  for (int index = 0; index < cycles; ++index) {
    top->clk_i = 0;
    top->vec_valid_i = timing_chance(0.5);
    top->ctx_req_ready_i = static_cast<uint32_t>(timing() & 0x1f);
    top->ctx_rsp_valid_i = 0;
    top->eval();
    check(!top->vec_ready_o, "vec_ready_o high in reset");
    check(!top->llr_valid_o && !top->ctx_release_valid_o, "record or release in reset");
    top->clk_i = 1;
    top->eval();
    ++cycle;
  }
  top->rst_ni = 1;
  for (int index : feed) groups[index].slot = -1;
  clear_state();
}

void check_counters() {
  auto text = [](const char* name, long want, long seen) {
    return std::string(name) + " expected " + std::to_string(want) + ", seen " + std::to_string(seen);
  };
  check(top->retries_o == static_cast<uint32_t>(expected.retries), text("retries_o", expected.retries, top->retries_o));
  check(top->fallbacks_o == static_cast<uint32_t>(expected.fallbacks),
        text("fallbacks_o", expected.fallbacks, top->fallbacks_o));
  check(top->dropped_o == static_cast<uint32_t>(expected.dropped), text("dropped_o", expected.dropped, top->dropped_o));
  check(top->vectors_o == static_cast<uint32_t>(expected.vectors), text("vectors_o", expected.vectors, top->vectors_o));
  for (int stage = 0; stage < kStages; ++stage) {
    const long survivors = static_cast<long>(top->survivors_o[stage]);
    const long examined = static_cast<long>(top->examined_o[stage]);
    check(survivors == expected.survivors[stage],
          text(("survivors_o[" + std::to_string(stage) + "]").c_str(), expected.survivors[stage], survivors));
    check(examined == expected.examined[stage],
          text(("examined_o[" + std::to_string(stage) + "]").c_str(), expected.examined[stage], examined));
  }
  check(events.vectors == expected.vectors, text("vector_done events", expected.vectors, events.vectors));
  check(events.retries == expected.retries, text("retry events", expected.retries, events.retries));
  check(events.fallbacks == expected.fallbacks, text("fallback events", expected.fallbacks, events.fallbacks));
  check(events.dropped == expected.dropped, text("paths_dropped events", expected.dropped, events.dropped));
}

// Runs until every queued vector has its record, then checks the counters
void drain() {
  records_phase = 0;
  last_progress = cycle;
  while (!feed.empty() || !in_flight.empty()) step();
  for (int settle = 0; settle < kSettleCycles; ++settle) step();
  for (int slot = 0; slot < kSlots; ++slot) {
    check(slots[slot].count == 0 && slots[slot].releases == slots[slot].dispatched,
          "slot " + std::to_string(slot) + ": " + std::to_string(slots[slot].dispatched) + " vectors, " +
              std::to_string(slots[slot].releases) + " releases, count left " + std::to_string(slots[slot].count));
  }
  check(top->in_stages_o == 0, "in_stages_o not zero after the drain");
  check_counters();
  std::printf("%-34s %4ld records, %7ld cycles, retries %ld, fallbacks %ld, dropped %ld, max in stages %d\n",
              phase.c_str(), records_phase, cycle, expected.retries, expected.fallbacks, expected.dropped,
              max_in_stages);
}

void queue(Group group) {
  groups.push_back(std::move(group));
  feed.push_back(static_cast<int>(groups.size()) - 1);
}

void queue_spec(const GroupSpec& spec, int count = 1) {
  for (int index = 0; index < count; ++index) queue(make_group(spec));
}

// Counters restart with each phase so that each is checked on its own
void start_phase(const std::string& name, double gaps, int gap_limit, double grants) {
  phase = name;
  reset(random_int(1, 4));
  gap_probability = gaps;
  gap_max = gap_limit;
  grant_probability = grants;
  max_in_stages = 0;
  records_phase = 0;
}

uint64_t parse_seed(int argc, char** argv) {
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], "+seed=", 6) == 0) return std::strtoull(argv[index] + 6, nullptr, 10);
  }
  return 1;
}

int total_fallbacks(const DetectResult& result, int from, int to) {
  int count = 0;
  for (int depth = from; depth < to; ++depth) count += result.stages[depth].fallbacks;
  return count;
}

}  // namespace

int main(int argc, char** argv) {
  context = new VerilatedContext;
  context->commandArgs(argc, argv);
  rng.seed(parse_seed(argc, argv));
  timing.seed(parse_seed(argc, argv) * 0x9e3779b97f4a7c15ull + 1);
  top = std::make_unique<Vtb_pra_engine>(context);
  clear_state();

  // Start with reset high so that its assertion is an edge for the asynchronous flops
  top->rst_ni = 1;
  top->clk_i = 0;
  top->eval();

  // FIRST CYCLE AFTER RESET
  phase = "first cycle after reset";
  reset(4);
  queue_spec({64, 4, {Qam::k64}, 32, 16, 0.25, 20.0, false, false, Fill::kClamped, 4});
  load_slots();
  step(true);
  drain();

  // NOMINAL
  start_phase("64-QAM x4, 20 dB, random gaps", 0.5, 40, 0.6);
  queue_spec({64, 4, {Qam::k64}, 32, 16, 0.25, 20.0, false, false, Fill::kClamped, 16}, 3);
  drain();

  start_phase("64-QAM x4, 20 dB, full rate", 0.0, 0, 1.0);
  queue_spec({64, 4, {Qam::k64}, 32, 16, 0.25, 20.0, false, false, Fill::kClamped, 16}, 3);
  drain();

  // DR-02
  start_phase("noise-free, every order", 0.2, 10, 0.7);
  for (int order = 0; order < 4; ++order) {
    queue_spec({64, 4, {static_cast<Qam>(order)}, 32, 16, 0.25, 20.0, true, false, Fill::kClamped, 6});
  }
  queue_spec({64, 4, {Qam::kQpsk, Qam::k256}, 32, 16, 0.25, 20.0, true, false, Fill::kClamped, 6});
  drain();

  start_phase("QPSK mixed with 256-QAM, 24 dB", 0.2, 10, 0.7);
  queue_spec({64, 4, {Qam::kQpsk, Qam::k256, Qam::k256, Qam::kQpsk}, 32, 16, 0.25, 24.0, false, false,
              Fill::kClamped, 16});
  queue_spec({64, 3, {Qam::k256, Qam::kQpsk}, 32, 16, 0.25, 24.0, false, false, Fill::kWorst, 8});
  drain();

  // DR-05
  start_phase("MMSE loading", 0.3, 20, 0.7);
  queue_spec({64, 4, {Qam::k64}, 32, 16, 0.25, 20.0, false, true, Fill::kClamped, 16});
  queue_spec({64, 4, {Qam::k16, Qam::k64}, 32, 16, 0.25, 14.0, false, true, Fill::kWorst, 12});
  drain();

  // DR-03: every child fails twice, in both fill modes
  for (Fill fill : {Fill::kClamped, Fill::kWorst}) {
    const std::string mode = fill == Fill::kClamped ? "clamped" : "worst";
    start_phase("every child fails, " + mode, 0.2, 10, 0.8);
    queue_spec({64, 4, {Qam::k64}, 32, 16, 1.0 / 256, 20.0, false, false, fill, 12});

    // Fallback at the last depth only, then an earlier fallback with a late
    // nearest point far outside
    Group group = make_group({64, 4, {Qam::k64}, 32, 16, 0.25, 20.0, false, false, fill, 12});
    int last_depth = 0;
    int early = 0;
    for (size_t re = 0; re < group.vectors.size(); ++re) {
      if (re % 2 == 0) {
        last_depth += craft_vector(group, re, {3}, [](const Vector&, const DetectResult& result) {
          return result.stages[3].fallbacks == 1 && total_fallbacks(result, 0, 3) == 0;
        });
      } else {
        early += craft_vector(group, re, {1, 3}, [&](const Vector&, const DetectResult& result) {
          return result.stages[1].fallbacks == 1 && result.radius > 2 * group.ctx.radius;
        });
      }
    }
    check(last_depth >= 4 && early >= 4, "too few crafted fallback vectors (" + std::to_string(last_depth) + ", " +
                                             std::to_string(early) + ")");
    queue(std::move(group));
    drain();
  }

  // DR-14
  start_phase("rings inside the radius", 0.2, 10, 0.8);
  queue_spec({64, 4, {Qam::k64}, 32, 16, 1.0, 20.0, false, false, Fill::kClamped, 8});
  queue_spec({64, 4, {Qam::kQpsk}, 32, 16, 1.0, 0.0, false, false, Fill::kClamped, 8});
  queue_spec({64, 2, {Qam::k16}, 16, 8, 4.0, 6.0, false, false, Fill::kWorst, 6});
  drain();

  // DR-15: the retry reads the same set, and the fallback takes the best
  // survivor. Two segments leave the survivors far from metric order, so the
  // best one is rarely fetched first.
  start_phase("retry and best-survivor fallback", 0.2, 10, 0.8);
  {
    Group group = make_group({64, 4, {Qam::k64}, 32, 2, 0.25, 20.0, false, false, Fill::kClamped, 16});
    int retries = 0;
    int fallbacks = 0;
    for (size_t re = 0; re < group.vectors.size(); ++re) {
      bool crafted = false;
      for (int depth = 3; depth >= 1 && !crafted && fallbacks < 8; --depth) {
        const std::vector<Path> survivors = survivors_entering(group.ctx, group.vectors[re], depth);
        if (survivors.size() < 2) continue;
        const auto best = std::min_element(survivors.begin(), survivors.end(),
                                           [](const Path& a, const Path& b) { return a.metric < b.metric; });
        if (best == survivors.begin() || best->metric == survivors.front().metric) continue;
        crafted = craft_vector(group, re, {depth}, [&](const Vector&, const DetectResult& result) {
          return result.stages[depth].fallbacks == 1 && total_fallbacks(result, 0, depth) == 0;
        });
        fallbacks += crafted;
      }
      if (crafted) continue;
      const int depth = 1 + static_cast<int>(re % 3);
      retries += craft_vector(group, re, {depth}, [&](const Vector&, const DetectResult& result) {
        return result.stages[depth].retries == 1 && result.stages[depth].fallbacks == 0 &&
               result.stages[depth].fetched >= 8;
      });
    }
    check(retries >= 3 && fallbacks >= 3, "too few crafted retry and fallback vectors (" + std::to_string(retries) +
                                              ", " + std::to_string(fallbacks) + ")");
    queue(std::move(group));
  }
  drain();

  // DEADLOCK: eight layers at full rate fill the loop to its limit
  start_phase("eight layers at full rate", 0.0, 0, 1.0);
  queue_spec({64, 8, {Qam::k64}, 32, 16, 0.25, 20.0, false, false, Fill::kClamped, 16}, 2);
  drain();
  check(max_in_stages == kLoopVectors,
        "eight-layer stream at full rate reached " + std::to_string(max_in_stages) + " vectors in the stages, not " +
            std::to_string(kLoopVectors));

  // Four layers at full rate go past the loop limit
  start_phase("four layers at full rate", 0.0, 0, 1.0);
  queue_spec({64, 4, {Qam::k64}, 32, 16, 0.25, 20.0, false, false, Fill::kClamped, 16}, 3);
  drain();
  check(max_in_stages > kLoopVectors && max_in_stages <= kMaxInStages,
        "four-layer stream at full rate reached " + std::to_string(max_in_stages) + " vectors in the stages");

  // Layer counts 1 to 8 share the engine, so records leave out of order
  start_phase("every layer count", 0.3, 15, 0.7);
  for (int layers = 1; layers <= 8; ++layers) {
    const Qam qam = static_cast<Qam>(random_int(0, 3));
    queue_spec({layers <= 4 ? 64 : 32, layers, {qam}, 16, 16, 0.25, 18.0, false, chance(0.5), Fill::kClamped, 4});
  }
  drain();

  // K AND SEGMENT CORNERS
  start_phase("K = 1 and l = 1", 0.2, 10, 0.8);
  queue_spec({64, 4, {Qam::k64}, 1, 16, 0.25, 20.0, false, false, Fill::kClamped, 8});
  queue_spec({64, 4, {Qam::k64}, 64, 1, 0.5, 20.0, false, false, Fill::kClamped, 8});
  queue_spec({64, 4, {Qam::k16}, 1, 1, 0.25, 16.0, false, false, Fill::kWorst, 8});
  queue_spec({64, 4, {Qam::k64}, 32, 1, 1.0, 20.0, false, false, Fill::kClamped, 4});
  drain();

  // RANDOM JOBS
  start_phase("random jobs", 0.3, 20, 0.7);
  for (int index = 0; index < 10; ++index) {
    GroupSpec spec;
    spec.layers = random_int(1, 8);
    spec.rx = spec.layers <= 4 ? 64 : 32;
    spec.qam.clear();
    for (int layer = 0; layer < spec.layers; ++layer) spec.qam.push_back(static_cast<Qam>(random_int(0, 3)));
    spec.k = chance(0.2) ? random_int(1, 4) : random_int(4, 64);
    spec.segments = random_int(1, 16);
    spec.alpha = uniform(0.1, 0.8);
    spec.esn0 = uniform(6.0, 30.0);
    spec.mmse = chance(0.5);
    spec.fill = chance(0.5) ? Fill::kClamped : Fill::kWorst;
    spec.size = random_int(1, 16);
    queue_spec(spec);
  }
  drain();

  // RESET UNDER TRAFFIC
  for (int round = 0; round < 4; ++round) {
    start_phase("reset under traffic " + std::to_string(round), 0.1, 5, 0.8);
    queue_spec({64, round % 2 ? 8 : 4, {Qam::k64}, 32, 16, 0.25, 20.0, false, false, Fill::kClamped, 16});
    const int done = random_int(0, 8);
    while (records_phase < done || in_flight.size() < 2) step();
    for (int index = random_int(0, 40); index > 0; --index) step();
    check(!in_flight.empty(), "no vector in flight at the reset");
    reset(random_int(1, 4));
    queue_spec({64, 4, {static_cast<Qam>(round)}, 16, 16, 0.25, 20.0, false, false, Fill::kClamped, 6});
    load_slots();
    step(true);
    drain();
  }

  top->final();
  write_coverage(*context);
  top.reset();
  std::printf("%ld records, %ld cycles\n", records, cycle);
  std::printf("tb_pra_engine: PASS (%ld checks)\n", checks);
  return 0;
}
