#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../../coverage/coverage_write.h"
#include "../../wide_bits.h"
#include "../../../model/pra_detect_model.h"
#include "Vtb_pra_extend.h"
#include "verilated.h"

using namespace pra;

namespace {

constexpr long kWatchdogCycles = 20000000;
constexpr long kPhaseCycles = 2000000;

VerilatedContext* context = nullptr;
std::unique_ptr<Vtb_pra_extend> top;
std::mt19937_64 rng;
long cycle = 0;
long checks = 0;
std::string phase = "start";

[[noreturn]] void fail(const std::string& what) {
  std::printf("tb_pra_extend: FAIL in phase '%s' at cycle %ld\n  %s\n", phase.c_str(), cycle, what.c_str());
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

uint64_t pack_sym(const Path& path) {
  uint64_t word = 0;
  for (int depth = 0; depth < kMaxLayers; ++depth) word |= static_cast<uint64_t>(path.sym[depth]) << (8 * depth);
  return word;
}

uint64_t field(int64_t value, int width) { return static_cast<uint64_t>(value) & ((uint64_t{1} << width) - 1); }

std::string path_text(uint32_t metric, uint64_t sym) {
  char text[64];
  std::snprintf(text, sizeof text, "metric 0x%06x sym 0x%016llx", metric, static_cast<unsigned long long>(sym));
  return text;
}

std::string vec_text(const StageVec& vec, int vid, size_t survivors) {
  char text[256];
  std::snprintf(text, sizeof text,
                "attempt vid %d root %d nearest %d depth %d qam %d zt (%lld, %lld) l_tt %lld radius %u, %zu survivors",
                vid, vec.root, vec.nearest, vec.depth, static_cast<int>(vec.qam), static_cast<long long>(vec.zt.re),
                static_cast<long long>(vec.zt.im), static_cast<long long>(vec.row[vec.depth].re), vec.radius,
                survivors);
  return text;
}

// RING REACH
// Ring sizes of an order by |x|^2, counted on the grid
std::map<int, int> grid_rings(Qam qam) {
  std::map<int, int> rings;
  const int max_coord = qam_max_coord(qam);
  for (int re = -max_coord; re <= max_coord; re += 2) {
    for (int im = -max_coord; im <= max_coord; im += 2) ++rings[re * re + im * im];
  }
  return rings;
}

// Points that a survivor examines at the saturated radius, as a range. The
// margin covers the CORDIC gain and the roundings of mag and R_k, so a ring
// near its limit counts in the upper end only.
std::pair<long, long> saturated_radius_points(const StageVec& vec, const Path& path) {
  constexpr double kReachMargin = 1.0 / 256.0;
  double pc_re = vec.zt.re / 524288.0;
  double pc_im = vec.zt.im / 524288.0;
  for (int j = 0; j < vec.depth; ++j) {
    const Point x = sym_point(path.sym[j]);
    const double lre = vec.row[j].re / 4194304.0;
    const double lim = vec.row[j].im / 4194304.0;
    pc_re -= lre * x.i - lim * x.q;
    pc_im -= lre * x.q + lim * x.i;
  }
  pc_re = std::clamp(pc_re, -32.0, 32.0);
  pc_im = std::clamp(pc_im, -32.0, 32.0);
  const double magnitude = std::hypot(pc_re, pc_im);
  const double ltt = std::max<int64_t>(vec.row[vec.depth].re, 0) / 4194304.0;
  const double reach = std::sqrt((kMetricMax - path.metric) / 65536.0);

  long low = 0;
  long high = 0;
  for (const auto& [rho2, points] : grid_rings(vec.qam)) {
    const double gap = std::abs(magnitude - ltt * std::sqrt(static_cast<double>(rho2)));
    if (gap + kReachMargin <= reach) low += points;
    if (gap - kReachMargin <= reach) high += points;
  }
  return {low, high};
}

// ATTEMPTS
struct Attempt {
  int vid = 0;
  StageVec vec;
  std::vector<Path> survivors;
  ExtendResult expected;
  std::array<size_t, kPsBlocks> seen{};  // children matched per block
  std::array<bool, kPsBlocks> ended{};
  std::set<std::pair<uint64_t, uint32_t>> children_seen;
};

std::deque<Attempt> attempts;  // sent or waiting, oldest first
size_t vec_next = 0;          // next attempt whose vector is sent
size_t surv_attempt = 0;      // attempt whose survivors are sent
size_t surv_index = 0;
size_t report_next = 0;       // next attempt whose report is expected
std::array<size_t, kPsBlocks> block_attempt{};  // attempt each block is emitting
size_t retired = 0;           // attempts removed from the front
int surv_gap = 0;
double surv_gap_probability = 0.2;
double child_stall_probability = 0.3;
bool trace = false;
long children_total = 0;
long attempts_total = 0;
long empty_total = 0;

Attempt& attempt_at(size_t absolute) { return attempts[absolute - retired]; }
size_t attempt_end() { return retired + attempts.size(); }

// A vector for a vid waits for the report of that vid's previous attempt
bool vec_allowed(size_t absolute) {
  const int vid = attempt_at(absolute).vid;
  for (size_t older = retired; older < absolute; ++older) {
    if (attempt_at(older).vid == vid && older >= report_next) return false;
  }
  return absolute <= surv_attempt + 1;
}

void drive_vec() {
  top->vec_valid_i = 0;
  if (vec_next >= attempt_end() || !vec_allowed(vec_next)) return;
  const Attempt& attempt = attempt_at(vec_next);
  const StageVec& vec = attempt.vec;
  top->vec_valid_i = 1;
  top->vec_vid_i = attempt.vid;
  top->vec_root_i = vec.root;
  top->vec_nearest_i = vec.nearest;
  top->vec_depth_i = vec.depth;
  top->vec_qam_i = static_cast<int>(vec.qam);
  top->vec_zt_re_i = field(vec.zt.re, 24);
  top->vec_zt_im_i = field(vec.zt.im, 24);
  for (int j = 0; j < kMaxLayers; ++j) {
    tb::put_bits(top->vec_row_re_i, 24 * j, 24, field(vec.row[j].re, 24));
    tb::put_bits(top->vec_row_im_i, 24 * j, 24, field(vec.row[j].im, 24));
  }
  top->vec_radius_i = vec.radius;
}

void drive_surv() {
  top->surv_valid_i = 0;
  if (surv_attempt >= vec_next) return;
  if (surv_gap > 0) return;
  const Attempt& attempt = attempt_at(surv_attempt);
  const Path& path = attempt.survivors[surv_index];
  top->surv_valid_i = 1;
  top->surv_vid_i = attempt.vid;
  top->surv_last_i = surv_index + 1 == attempt.survivors.size();
  top->surv_metric_i = path.metric;
  top->surv_sym_i = pack_sym(path);
}

void collect_child(int block) {
  const bool eoa = (top->child_eoa_o >> block) & 1;
  const int vid = (top->child_vid_o >> block) & 1;
  const uint32_t metric = static_cast<uint32_t>(tb::get_bits(top->child_metric_o, 24 * block, 24));
  const uint64_t sym = tb::get_bits(top->child_sym_o, 64 * block, 64);
  size_t& index = block_attempt[block];
  if (index >= vec_next) fail("block " + std::to_string(block) + " sent a beat with no attempt in flight");
  Attempt& attempt = attempt_at(index);
  const std::string where = "block " + std::to_string(block) + ", " + vec_text(attempt.vec, attempt.vid, attempt.survivors.size());
  const auto& expected = attempt.expected.children[block];
  size_t& seen = attempt.seen[block];

  check(vid == attempt.vid, where + ": beat vid " + std::to_string(vid));
  if (eoa) {
    check(seen == expected.size(), where + ": eoa after " + std::to_string(seen) + " children, expected " +
                                       std::to_string(expected.size()));
    attempt.ended[block] = true;
    ++index;
    return;
  }
  if (seen >= expected.size()) {
    fail(where + ": extra child " + path_text(metric, sym) + " after " + std::to_string(seen) + " expected children");
  }
  // Survivors differ in their symbols, so no child may repeat within an attempt
  check(attempt.children_seen.insert({sym, metric}).second, where + ": duplicate child " + path_text(metric, sym));
  const Path& want = expected[seen];
  check(metric == want.metric && sym == pack_sym(want),
        where + ": child " + std::to_string(seen) + " expected " + path_text(want.metric, pack_sym(want)) +
            ", seen " + path_text(metric, sym));
  ++seen;
  ++children_total;
}

void collect_report() {
  if (report_next >= vec_next) fail("report with no attempt in flight");
  const Attempt& attempt = attempt_at(report_next);
  const std::string where = vec_text(attempt.vec, attempt.vid, attempt.survivors.size());
  bool ended = true;
  for (bool block_ended : attempt.ended) ended = ended && block_ended;
  check(ended, where + ": report before every block's eoa");
  check(static_cast<int>(top->report_vid_o) == attempt.vid &&
            static_cast<int>(top->report_children_o) == attempt.expected.passed &&
            static_cast<int>(top->report_examined_o) == attempt.expected.examined,
        where + ": report expected vid " + std::to_string(attempt.vid) + " children " +
            std::to_string(attempt.expected.passed) + " examined " + std::to_string(attempt.expected.examined) +
            ", seen vid " + std::to_string(top->report_vid_o) + " children " +
            std::to_string(top->report_children_o) + " examined " + std::to_string(top->report_examined_o));
  // At the saturated radius every examined point passes, but only the rings within reach of r - Gamma are walked
  if (attempt.vec.radius == kMetricMax && !attempt.vec.nearest) {
    long fewest = 0;
    long most = 0;
    for (const Path& path : attempt.survivors) {
      const auto [low, high] = saturated_radius_points(attempt.vec, path);
      fewest += low;
      most += high;
    }
    const long examined = static_cast<long>(top->report_examined_o);
    check(examined == static_cast<long>(top->report_children_o) && examined >= fewest && examined <= most,
          where + ": saturated radius, expected " + std::to_string(fewest) + " to " + std::to_string(most) +
              " points examined and all passed, seen " + std::to_string(examined) + " and " +
              std::to_string(top->report_children_o));
  }
  ++report_next;
  ++attempts_total;
  empty_total += attempt.expected.passed == 0;
}

void step(bool first_after_reset = false) {
  if (cycle >= kWatchdogCycles) fail("watchdog: cycle limit reached");
  top->clk_i = 0;
  drive_vec();
  drive_surv();
  uint32_t ready = 0;
  for (int block = 0; block < kPsBlocks; ++block) ready |= chance(child_stall_probability) ? 0u : 1u << block;
  top->child_ready_i = ready;
  top->eval();

  if (first_after_reset) check(!top->vec_ready_o && !top->surv_ready_o, "ready asserted in the first cycle after reset");

  // Transfers of this cycle
  const bool vec_taken = top->vec_valid_i && top->vec_ready_o;
  const bool surv_taken = top->surv_valid_i && top->surv_ready_o;
  const uint32_t child_taken = top->child_valid_o & top->child_ready_i;
  for (int block = 0; block < kPsBlocks; ++block) {
    if ((child_taken >> block) & 1) collect_child(block);
  }
  if (top->report_valid_o) collect_report();
  if (vec_taken) {
    if (trace) std::printf("cycle %ld vec %zu\n", cycle, vec_next);
    ++vec_next;
  }
  if (surv_gap > 0) {
    --surv_gap;
  } else if (surv_taken) {
    if (++surv_index == attempt_at(surv_attempt).survivors.size()) {
      ++surv_attempt;
      surv_index = 0;
    }
    if (chance(surv_gap_probability)) surv_gap = random_int(1, 3);
  }

  // Retire finished attempts
  while (!attempts.empty() && retired < report_next) {
    bool done = true;
    for (int block = 0; block < kPsBlocks; ++block) done = done && block_attempt[block] > retired;
    if (!done) break;
    attempts.pop_front();
    ++retired;
  }

  top->clk_i = 1;
  top->eval();
  ++cycle;
}

void run_until_done() {
  const long limit = cycle + kPhaseCycles;
  while (report_next < attempt_end()) {
    if (cycle > limit) fail("phase watchdog: attempts did not finish");
    step();
  }
  for (int settle = 0; settle < 20; ++settle) step();
  check(top->child_valid_o == 0 && !top->report_valid_o, "output after the last report");
}

void reset(int cycles) {
  top->rst_ni = 0;
  for (int index = 0; index < cycles; ++index) {
    top->clk_i = 0;
    top->vec_valid_i = chance(0.5);
    top->surv_valid_i = chance(0.5);
    top->child_ready_i = 0xff;
    top->eval();
    check(!top->vec_ready_o && !top->surv_ready_o, "ready asserted in reset");
    top->clk_i = 1;
    top->eval();
    ++cycle;
  }
  top->rst_ni = 1;
  attempts.clear();
  retired = vec_next = surv_attempt = surv_index = report_next = 0;
  block_attempt = {};
  surv_gap = 0;
}

// STIMULUS
int64_t to_raw(double value, int frac, int width) {
  const double scaled = std::round(value * std::ldexp(1.0, frac));
  const double limit = std::ldexp(1.0, width - 1);
  return static_cast<int64_t>(std::clamp(scaled, -limit, limit - 1));
}

Point random_point(Qam qam) {
  const int max_coord = qam_max_coord(qam);
  return {2 * random_int(0, max_coord) - max_coord, 2 * random_int(0, max_coord) - max_coord};
}

struct AttemptSpec {
  Qam qam = Qam::k64;
  int depth = 1;
  int survivors = 16;
  double noise = 0.5;          // spread of Pc around a point, in grid units
  double radius_scale = 2.0;   // radius in units of l_tt^2
  bool root = false;
  bool nearest = false;
  bool huge_radius = false;
  bool tiny_radius = false;
  bool mixed = true;           // symbols of earlier depths from any order
};

int next_vid = 0;

void queue_attempt(const AttemptSpec& spec, int vid = -1) {
  Attempt attempt;
  attempt.vid = vid >= 0 ? vid : next_vid;
  if (vid < 0) next_vid ^= 1;
  StageVec& vec = attempt.vec;
  vec.root = spec.root;
  vec.nearest = spec.nearest;
  vec.depth = spec.root ? 0 : spec.depth;
  vec.qam = spec.qam;

  // Row of L with the constellation scale of each depth
  std::array<Qam, kMaxLayers> orders{};
  for (int j = 0; j < vec.depth; ++j) orders[j] = spec.mixed ? static_cast<Qam>(random_int(0, 3)) : spec.qam;
  const double ltt = uniform(0.3, 1.0) * qam_scale(spec.qam) * (chance(0.05) ? 0.1 : 1.0);
  vec.row[vec.depth] = {to_raw(ltt, 22, 24), 0};
  if (chance(0.02)) vec.row[vec.depth].re = -vec.row[vec.depth].re;
  for (int j = 0; j < vec.depth; ++j) {
    vec.row[j] = {to_raw(uniform(-0.5, 0.5) * qam_scale(orders[j]), 22, 24),
                  to_raw(uniform(-0.5, 0.5) * qam_scale(orders[j]), 22, 24)};
  }

  // Survivors share symbols with one transmitted prefix
  Path truth;
  for (int j = 0; j < vec.depth; ++j) truth.sym[j] = sym_index(random_point(orders[j]));
  const Point target = random_point(spec.qam);
  double zre = ltt * (target.i + spec.noise * uniform(-1, 1));
  double zim = ltt * (target.q + spec.noise * uniform(-1, 1));
  for (int j = 0; j < vec.depth; ++j) {
    const Point x = sym_point(truth.sym[j]);
    const double lre = vec.row[j].re / 4194304.0;
    const double lim = vec.row[j].im / 4194304.0;
    zre += lre * x.i - lim * x.q;
    zim += lre * x.q + lim * x.i;
  }
  vec.zt = {to_raw(zre, 19, 24), to_raw(zim, 19, 24)};

  const double unit = std::max(ltt * ltt, 1e-6) * 65536.0;
  uint64_t radius = static_cast<uint64_t>(spec.radius_scale * unit * uniform(0.5, 1.5)) + 1;
  if (spec.huge_radius) radius = chance(0.5) ? kMetricMax : std::min<uint64_t>(kMetricMax, 2000 * unit + 1000000);
  if (spec.tiny_radius) radius = random_int(0, 40);
  vec.radius = sat_metric(radius);

  const int count = (spec.root || spec.nearest) ? 1 : spec.survivors;
  for (int n = 0; n < count; ++n) {
    Path path;
    if (!spec.root) {
      for (int j = 0; j < vec.depth; ++j) {
        path.sym[j] = chance(0.5) ? truth.sym[j] : sym_index(random_point(orders[j]));
      }
      const uint64_t bound = spec.nearest ? kMetricMax : vec.radius;
      path.metric = static_cast<uint32_t>(std::uniform_int_distribution<uint64_t>(0, bound)(rng));
      if (spec.tiny_radius) path.metric = std::min<uint32_t>(path.metric, vec.radius);
      if (chance(0.2) && !spec.nearest) path.metric = static_cast<uint32_t>(std::uniform_int_distribution<uint64_t>(0, vec.radius / 8)(rng));
    }
    const bool repeated = std::any_of(attempt.survivors.begin(), attempt.survivors.end(),
                                      [&](const Path& other) { return other.sym == path.sym; });
    if (!repeated) attempt.survivors.push_back(path);
  }
  attempt.expected = extend_attempt(vec, attempt.survivors);

  attempts.push_back(attempt);
}

AttemptSpec random_spec() {
  AttemptSpec spec;
  spec.qam = static_cast<Qam>(random_int(0, 3));
  spec.depth = random_int(1, 7);
  spec.survivors = random_int(1, 64);
  spec.noise = uniform(0.0, 1.5);
  spec.radius_scale = uniform(0.2, 12.0);
  spec.root = chance(0.1);
  spec.nearest = !spec.root && chance(0.05);
  spec.huge_radius = chance(0.03);
  spec.tiny_radius = chance(0.05);
  if (spec.huge_radius) spec.survivors = random_int(1, 8);
  return spec;
}

uint64_t parse_seed(int argc, char** argv) {
  for (int index = 1; index < argc; ++index) {
    if (std::strncmp(argv[index], "+seed=", 6) == 0) return std::strtoull(argv[index] + 6, nullptr, 10);
  }
  return 1;
}

}  // namespace

int main(int argc, char** argv) {
  context = new VerilatedContext;
  context->commandArgs(argc, argv);
  rng.seed(parse_seed(argc, argv));
  for (int index = 1; index < argc; ++index) trace = trace || std::strcmp(argv[index], "+trace") == 0;
  top = std::make_unique<Vtb_pra_extend>(context);

  // Start with reset high so that its assertion is an edge for the asynchronous flops
  top->rst_ni = 1;
  top->clk_i = 0;
  top->eval();

  phase = "first cycle after reset";
  reset(4);
  queue_attempt({Qam::k16, 1, 8, 0.5, 3.0});
  step(true);
  run_until_done();

  phase = "every order";
  for (int order = 0; order < 4; ++order) {
    for (int index = 0; index < 6; ++index) {
      AttemptSpec spec;
      spec.qam = static_cast<Qam>(order);
      spec.depth = random_int(1, 7);
      spec.survivors = random_int(1, 64);
      spec.noise = uniform(0.0, 1.2);
      spec.radius_scale = uniform(0.5, 8.0);
      queue_attempt(spec);
    }
  }
  run_until_done();

  phase = "root dealing";
  for (int order = 0; order < 4; ++order) {
    for (int index = 0; index < 4; ++index) {
      AttemptSpec spec;
      spec.qam = static_cast<Qam>(order);
      spec.root = true;
      spec.noise = uniform(0.0, 2.0);
      spec.radius_scale = index == 3 ? 400.0 : uniform(1.0, 30.0);
      queue_attempt(spec);
    }
  }
  run_until_done();

  phase = "mixed orders";
  for (int index = 0; index < 40; ++index) {
    AttemptSpec spec = random_spec();
    spec.root = false;
    spec.nearest = false;
    spec.mixed = true;
    queue_attempt(spec);
  }
  run_until_done();

  // A large radius puts whole rings inside it
  phase = "rings inside the radius";
  for (int order = 0; order < 4; ++order) {
    for (int index = 0; index < 3; ++index) {
      AttemptSpec spec;
      spec.qam = static_cast<Qam>(order);
      spec.depth = random_int(1, 3);
      spec.survivors = order == 3 ? 3 : random_int(4, 16);
      spec.huge_radius = true;
      spec.root = index == 2;
      queue_attempt(spec);
    }
  }
  for (int index = 0; index < 8; ++index) {
    AttemptSpec spec;
    spec.qam = Qam::kQpsk;
    spec.survivors = random_int(8, 64);
    spec.noise = 3.0;
    spec.radius_scale = uniform(4.0, 40.0);
    queue_attempt(spec);
  }
  run_until_done();

  phase = "empty attempts";
  for (int index = 0; index < 16; ++index) {
    AttemptSpec spec = random_spec();
    spec.nearest = false;
    spec.huge_radius = false;
    spec.tiny_radius = true;
    spec.noise = uniform(0.3, 1.0);
    const int vid = next_vid;
    queue_attempt(spec, vid);
    spec.tiny_radius = false;
    queue_attempt(spec, vid);
    next_vid ^= 1;
  }
  run_until_done();

  phase = "nearest-point mode";
  for (int index = 0; index < 24; ++index) {
    AttemptSpec spec = random_spec();
    spec.root = false;
    spec.nearest = true;
    spec.noise = uniform(0.0, 20.0);
    queue_attempt(spec);
  }
  run_until_done();

  phase = "backpressure";
  child_stall_probability = 0.85;
  surv_gap_probability = 0.0;
  for (int index = 0; index < 30; ++index) queue_attempt(random_spec());
  run_until_done();
  child_stall_probability = 0.3;
  surv_gap_probability = 0.2;

  phase = "random";
  for (int index = 0; index < 1500; ++index) queue_attempt(random_spec());
  run_until_done();

  phase = "reset under traffic";
  for (int round = 0; round < 10; ++round) {
    for (int index = 0; index < 6; ++index) queue_attempt(random_spec());
    const int run = random_int(5, 600);
    for (int index = 0; index < run; ++index) step();
    reset(random_int(1, 4));
    next_vid = 0;
    for (int index = 0; index < 3; ++index) queue_attempt(random_spec());
    step(true);
    run_until_done();
  }

  top->final();
  write_coverage(*context);
  top.reset();
  std::printf("%ld attempts (%ld empty), %ld children, %ld cycles\n", attempts_total, empty_total, children_total,
              cycle);
  std::printf("tb_pra_extend: PASS (%ld checks)\n", checks);
  return 0;
}
