#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../coverage/coverage_write.h"
#include "../../wide_bits.h"
#include "../../../model/pra_detect_model.h"
#include "Vtb_pra_asort.h"
#include "verilated.h"

using namespace pra;

namespace {

constexpr long kWatchdogCycles = 3000000;
constexpr long kPhaseCycles = 200000;

VerilatedContext* context = nullptr;
std::unique_ptr<Vtb_pra_asort> top;
std::mt19937_64 rng;
long cycle = 0;
bool trace = false;
long checks = 0;
std::string phase = "start";

[[noreturn]] void fail(const std::string& what) {
  std::printf("tb_pra_asort: FAIL in phase '%s' at cycle %ld\n  %s\n", phase.c_str(), cycle, what.c_str());
  top->final();
  top.reset();
  std::exit(1);
}

void check(bool condition, const std::string& what) {
  ++checks;
  if (!condition) fail(what);
}

int random_int(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); }
bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

uint64_t pack_sym(const Path& path) {
  uint64_t word = 0;
  for (int depth = 0; depth < kMaxLayers; ++depth) word |= static_cast<uint64_t>(path.sym[depth]) << (8 * depth);
  return word;
}

std::string path_text(uint32_t metric, uint64_t sym) {
  char text[64];
  std::snprintf(text, sizeof text, "metric 0x%06x sym 0x%016llx", metric, static_cast<unsigned long long>(sym));
  return text;
}

// STIMULUS
struct WriteItem {
  enum Kind { kCfg, kChild, kEoa, kClose, kIdle } kind = kIdle;
  int vid = 0;
  SortCfg cfg;
  Path path;
  int idle = 0;
};

struct Event {
  enum Kind { kCfg, kChild, kEoa, kClose } kind;
  SortCfg cfg;
  Path path;
};

// MODEL SIDE
enum class BankState { kFree, kOpen, kClosed };

struct ModelBank {
  Sorter sorter;
  BankState state = BankState::kFree;
  std::deque<Event> pending;
};

struct NearestExpect {
  int vid;
  uint32_t radius;
  uint32_t step;
};

std::array<ModelBank, 2> model;
std::deque<NearestExpect> nearest_expected;
long model_drops = 0;
long seen_drops = 0;

void model_reset() {
  for (auto& bank : model) {
    bank.sorter.clear();
    bank.state = BankState::kFree;
    bank.pending.clear();
  }
  nearest_expected.clear();
  model_drops = 0;
  seen_drops = 0;
}

void model_drain(int vid) {
  ModelBank& bank = model[vid];
  while (!bank.pending.empty() && bank.state != BankState::kClosed) {
    const Event event = bank.pending.front();
    bank.pending.pop_front();
    switch (event.kind) {
      case Event::kCfg:
        bank.sorter.configure(event.cfg);
        break;
      case Event::kChild: {
        bank.state = BankState::kOpen;
        const int before = bank.sorter.drops();
        bank.sorter.place(event.path);
        model_drops += bank.sorter.drops() - before;
        break;
      }
      case Event::kEoa:
        break;
      case Event::kClose:
        bank.state = BankState::kClosed;
        break;
    }
  }
}

// DRIVERS
struct Writer {
  std::deque<WriteItem> items;
  bool busy() const { return !items.empty(); }
};

struct ReadSession {
  bool active = false;
  int bank = 0;
  int port = 0;
  std::vector<std::pair<int, int>> order;  // segment, index
  size_t next = 0;
  int gap = 0;
  int release_delay = 0;
  bool pending_data = false;
  std::pair<int, int> in_flight;
};

Writer writer;
std::array<SortCfg, 2> accepted_cfg{};
std::array<ReadSession, 2> sessions;  // by bank
std::array<bool, 2> release_pulse{};
double child_gap_probability = 0.2;
double read_gap_probability = 0.3;
int max_release_delay = 30;

// Valid inputs driven this cycle
struct CycleInputs {
  bool cfg_valid = false;
  bool child_valid = false;
};

void clear_inputs() {
  top->cfg_valid_i = 0;
  top->child_valid_i = 0;
  top->close_valid_i = 0;
  top->rd_req_i = 0;
  top->release_valid_i = 0;
}

void drive_writer(CycleInputs& inputs) {
  if (writer.items.empty()) return;
  WriteItem& item = writer.items.front();
  switch (item.kind) {
    case WriteItem::kIdle:
      break;
    case WriteItem::kCfg:
      inputs.cfg_valid = true;
      top->cfg_valid_i = 1;
      top->cfg_vid_i = item.vid;
      top->cfg_nearest_i = item.cfg.nearest;
      top->cfg_radius_i = item.cfg.radius;
      top->cfg_step_i = item.cfg.seg_step;
      top->cfg_segments_i = item.cfg.segments;
      break;
    case WriteItem::kChild:
    case WriteItem::kEoa:
      inputs.child_valid = true;
      top->child_valid_i = 1;
      top->child_vid_i = item.vid;
      top->child_eoa_i = item.kind == WriteItem::kEoa;
      top->child_metric_i = item.kind == WriteItem::kEoa ? 0 : item.path.metric;
      top->child_sym_i = item.kind == WriteItem::kEoa ? 0 : pack_sym(item.path);
      break;
    case WriteItem::kClose:
      top->close_valid_i = 1;
      top->close_vid_i = item.vid;
      break;
  }
}

void advance_writer(const CycleInputs& inputs) {
  if (writer.items.empty()) return;
  WriteItem& item = writer.items.front();
  bool done = false;
  switch (item.kind) {
    case WriteItem::kIdle:
      done = --item.idle <= 0;
      break;
    case WriteItem::kCfg:
      if (inputs.cfg_valid && top->cfg_ready_o) {
        accepted_cfg[item.vid] = item.cfg;
        model[item.vid].pending.push_back({Event::kCfg, item.cfg, {}});
        done = true;
      }
      break;
    case WriteItem::kChild:
    case WriteItem::kEoa:
      if (inputs.child_valid && top->child_ready_o) {
        // The nearest-mode radius is formed while the child waits at the input, even behind a closed bank
        const SortCfg& cfg = accepted_cfg[item.vid];
        if (item.kind == WriteItem::kChild && cfg.nearest) {
          const uint32_t radius = sat_metric(uint64_t{item.path.metric} + cfg.radius);
          nearest_expected.push_back({item.vid, radius, segment_step(radius, cfg.segments)});
        }
        model[item.vid].pending.push_back(
            {item.kind == WriteItem::kEoa ? Event::kEoa : Event::kChild, {}, item.path});
        done = true;
      }
      break;
    case WriteItem::kClose:
      model[item.vid].pending.push_back({Event::kClose, {}, {}});
      done = true;
      break;
  }
  if (done) {
    const int vid = item.vid;
    const bool was_idle = item.kind == WriteItem::kIdle;
    writer.items.pop_front();
    if (!was_idle) model_drain(vid);
  }
}

void start_session(int bank) {
  ReadSession& session = sessions[bank];
  session = ReadSession();
  session.active = true;
  session.bank = bank;
  const ReadSession& other = sessions[1 - bank];
  session.port = other.active ? 1 - other.port : random_int(0, 1);
  session.release_delay = random_int(0, max_release_delay);

  // Counts and segment count against the model
  const ModelBank& expected = model[bank];
  const int segments = expected.sorter.segments();
  const uint32_t seen_segments = (top->bank_segments_o >> (5 * bank)) & 31;
  check(static_cast<int>(seen_segments) == segments,
        "bank " + std::to_string(bank) + " segment count: expected " + std::to_string(segments) + ", seen " +
            std::to_string(seen_segments));
  for (int segment = 0; segment < kMaxSegments; ++segment) {
    const int want = segment < segments ? expected.sorter.count(segment) : 0;
    const uint32_t seen = static_cast<uint32_t>(tb::get_bits(top->seg_count_o, (bank * 16 + segment) * 7, 7));
    check(static_cast<int>(seen) == want, "bank " + std::to_string(bank) + " segment " + std::to_string(segment) +
                                              " count: expected " + std::to_string(want) + ", seen " +
                                              std::to_string(seen));
    for (int index = 0; index < want; ++index) session.order.push_back({segment, index});
  }
  if (chance(0.5)) std::shuffle(session.order.begin(), session.order.end(), rng);
}

void check_read(const ReadSession& session) {
  const ModelBank& expected = model[session.bank];
  const auto [segment, index] = session.in_flight;
  const Path& want = expected.sorter.at(segment, index);
  const uint32_t metric = session.port == 0 ? top->rd_metric0_o : top->rd_metric1_o;
  const uint64_t sym = session.port == 0 ? top->rd_sym0_o : top->rd_sym1_o;
  const std::string where = "bank " + std::to_string(session.bank) + " port " + std::to_string(session.port) +
                            " segment " + std::to_string(segment) + " entry " + std::to_string(index);
  check(metric == want.metric && sym == pack_sym(want),
        where + ": expected " + path_text(want.metric, pack_sym(want)) + ", seen " + path_text(metric, sym));

  // Stored paths lie below the radius, in the segment whose current range holds them
  const Sorter& sorter = expected.sorter;
  check(metric <= sorter.radius(), where + ": metric above the radius " + std::to_string(sorter.radius()));
  check(metric <= sorter.threshold(segment), where + ": metric above the segment's upper threshold");
  const int nominal = sorter.nominal_segment(metric);
  bool below_full = nominal <= segment;
  for (int lower = nominal; lower < segment && below_full; ++lower) {
    below_full = sorter.count(lower) == sorter.segment_size();
  }
  check(below_full, where + ": handed over past a segment that is not full");
}

void drive_reader(int bank) {
  ReadSession& session = sessions[bank];
  if (!session.active) return;
  if (session.next < session.order.size()) {
    if (session.gap > 0) {
      --session.gap;
      return;
    }
    const auto [segment, index] = session.order[session.next];
    const int port = session.port;
    top->rd_req_i |= 1u << port;
    top->rd_bank_i = (top->rd_bank_i & ~(1u << port)) | (static_cast<uint32_t>(bank) << port);
    top->rd_seg_i = (top->rd_seg_i & ~(0xfu << (4 * port))) | (static_cast<uint32_t>(segment) << (4 * port));
    top->rd_index_i = (top->rd_index_i & ~(0x3fu << (6 * port))) | (static_cast<uint32_t>(index) << (6 * port));
    return;
  }
  if (session.pending_data) return;
  if (session.release_delay > 0) {
    --session.release_delay;
    return;
  }
  top->release_valid_i |= 1u << session.port;
  top->release_bank_i = (top->release_bank_i & ~(1u << session.port)) | (static_cast<uint32_t>(bank) << session.port);
  release_pulse[bank] = true;
}

void advance_reader(int bank) {
  ReadSession& session = sessions[bank];
  if (!session.active) return;
  if (release_pulse[bank]) {
    release_pulse[bank] = false;
    session.active = false;
    model[bank].sorter.clear();
    model[bank].state = BankState::kFree;
    model_drain(bank);
    return;
  }
  if (session.next < session.order.size() && (top->rd_req_i >> session.port) & 1) {
    session.in_flight = session.order[session.next++];
    session.pending_data = true;
    if (chance(read_gap_probability)) session.gap = random_int(1, 3);
  }
}

// One clock cycle with every process
void step(bool first_after_reset = false) {
  if (cycle >= kWatchdogCycles) fail("watchdog: cycle limit reached");
  clear_inputs();
  CycleInputs inputs;

  // Read data of the previous cycle's requests
  top->clk_i = 0;
  top->eval();
  for (auto& session : sessions) {
    if (session.active && session.pending_data) {
      check_read(session);
      session.pending_data = false;
    }
  }

  drive_writer(inputs);
  for (int bank = 0; bank < 2; ++bank) drive_reader(bank);
  top->eval();

  // Sampled outputs
  if (first_after_reset) check(!top->cfg_ready_o && !top->child_ready_o, "ready asserted in the first cycle after reset");
  if (top->drop_o) ++seen_drops;
  if (trace && (top->nearest_valid_o || (inputs.child_valid && top->child_ready_o) || (inputs.cfg_valid && top->cfg_ready_o))) {
    std::printf("cycle %ld nearest_valid %d vid %d radius %u | child %d vid %d eoa %d metric %u | cfg %d vid %d nearest %d\n", cycle,
                top->nearest_valid_o, top->nearest_vid_o, top->nearest_radius_o, inputs.child_valid && top->child_ready_o,
                top->child_vid_i, top->child_eoa_i, top->child_metric_i, inputs.cfg_valid && top->cfg_ready_o, top->cfg_vid_i, top->cfg_nearest_i);
  }
  if (top->nearest_valid_o) {
    if (nearest_expected.empty()) fail("nearest_valid_o without a nearest-mode child");
    const NearestExpect want = nearest_expected.front();
    nearest_expected.pop_front();
    check(static_cast<int>(top->nearest_vid_o) == want.vid && top->nearest_radius_o == want.radius &&
              top->nearest_step_o == want.step,
          "nearest outputs: expected vid " + std::to_string(want.vid) + " radius " + std::to_string(want.radius) +
              " step " + std::to_string(want.step) + ", seen vid " + std::to_string(top->nearest_vid_o) +
              " radius " + std::to_string(top->nearest_radius_o) + " step " + std::to_string(top->nearest_step_o));
  }
  check((top->bank_open_o & top->bank_readable_o) == 0, "a bank is open and readable at once");
  for (int bank = 0; bank < 2; ++bank) {
    const bool readable = (top->bank_readable_o >> bank) & 1;
    if (readable && !sessions[bank].active && !release_pulse[bank]) {
      check(model[bank].state == BankState::kClosed,
            "bank " + std::to_string(bank) + " readable before its vector was closed");
      start_session(bank);
    }
  }

  advance_writer(inputs);
  for (int bank = 0; bank < 2; ++bank) advance_reader(bank);

  top->clk_i = 1;
  top->eval();
  ++cycle;
}

bool quiet() {
  return !writer.busy() && !sessions[0].active && !sessions[1].active && model[0].pending.empty() &&
         model[1].pending.empty() && model[0].state == BankState::kFree && model[1].state == BankState::kFree;
}

void run_until_quiet() {
  const long limit = cycle + kPhaseCycles;
  while (!quiet()) {
    if (cycle > limit) fail("phase watchdog: traffic did not drain");
    step();
  }
  for (int settle = 0; settle < 12; ++settle) step();
  check(quiet(), "traffic after the drain");
  check(seen_drops == model_drops,
        "drops: expected " + std::to_string(model_drops) + ", seen " + std::to_string(seen_drops));
  check(nearest_expected.empty(), "nearest_valid_o missing for a nearest-mode child");
  check(top->bank_open_o == 0 && top->bank_readable_o == 0, "banks not free after the drain");
}

void reset(int cycles) {
  top->rst_ni = 0;
  for (int index = 0; index < cycles; ++index) {
    clear_inputs();
    top->cfg_valid_i = chance(0.5);
    top->child_valid_i = chance(0.5);
    top->clk_i = 0;
    top->eval();
    check(!top->cfg_ready_o && !top->child_ready_o, "ready asserted in reset");
    top->clk_i = 1;
    top->eval();
    ++cycle;
  }
  writer.items.clear();
  for (auto& session : sessions) session = ReadSession();
  release_pulse = {};
  model_reset();
  top->rst_ni = 1;
}

// VECTOR BUILDERS
uint32_t draw_metric(uint32_t radius, int segments, uint32_t step, int mode) {
  switch (mode) {
    case 0:
      return static_cast<uint32_t>(std::uniform_int_distribution<uint64_t>(0, radius)(rng));
    case 1:
      return static_cast<uint32_t>(std::uniform_int_distribution<uint64_t>(0, std::max<uint32_t>(step, 1))(rng)) %
             (radius + 1);
    case 2: {
      // On and just above the thresholds
      const int segment = random_int(1, segments);
      const uint64_t bound = segment == segments ? radius : uint64_t{step} * segment;
      const uint64_t metric = std::min<uint64_t>(bound + (chance(0.5) ? 0 : 1), radius);
      return static_cast<uint32_t>(metric);
    }
    case 3:
      return chance(0.5) ? 0 : radius;
    default:
      return static_cast<uint32_t>(std::uniform_int_distribution<uint64_t>(radius - std::min<uint32_t>(radius, step), radius)(rng));
  }
}

Path random_path(uint32_t metric) {
  Path path;
  path.metric = metric;
  for (auto& sym : path.sym) sym = static_cast<uint8_t>(rng());
  return path;
}

void push_idle() {
  if (chance(child_gap_probability)) writer.items.push_back({WriteItem::kIdle, 0, {}, {}, random_int(1, 4)});
}

uint32_t draw_radius() {
  switch (random_int(0, 4)) {
    case 0: return static_cast<uint32_t>(random_int(1, 64));
    case 1: return kMetricMax;
    default: return static_cast<uint32_t>(std::uniform_int_distribution<uint32_t>(1000, kMetricMax)(rng));
  }
}

struct VectorSpec {
  int vid = 0;
  int segments = 16;
  uint32_t radius = 0;
  int children = 0;
  int metric_mode = 0;
  int empty_attempts = 0;  // attempts with no child before the last one
  bool nearest = false;
};

void queue_vector(const VectorSpec& spec) {
  uint32_t radius = spec.radius;
  uint32_t step = segment_step(radius, spec.segments);

  for (int attempt = 0; attempt < spec.empty_attempts; ++attempt) {
    writer.items.push_back({WriteItem::kCfg, spec.vid, {false, radius, step, spec.segments}, {}, 0});
    push_idle();
    writer.items.push_back({WriteItem::kEoa, spec.vid, {}, {}, 0});
    if (attempt == 0) {
      radius = sat_metric(uint64_t{radius} * 2);
      step = sat_metric(uint64_t{step} * 2);
    }
  }

  if (spec.nearest) {
    writer.items.push_back({WriteItem::kCfg, spec.vid, {true, spec.radius, step, spec.segments}, {}, 0});
    const uint32_t metric = chance(0.2) ? kMetricMax - static_cast<uint32_t>(random_int(0, 3))
                                        : static_cast<uint32_t>(std::uniform_int_distribution<uint32_t>(0, kMetricMax)(rng));
    writer.items.push_back({WriteItem::kChild, spec.vid, {}, random_path(metric), 0});
  } else {
    writer.items.push_back({WriteItem::kCfg, spec.vid, {false, radius, step, spec.segments}, {}, 0});
    for (int child = 0; child < spec.children; ++child) {
      push_idle();
      const int mode = spec.metric_mode < 0 ? random_int(0, 4) : spec.metric_mode;
      writer.items.push_back(
          {WriteItem::kChild, spec.vid, {}, random_path(draw_metric(radius, spec.segments, step, mode)), 0});
    }
  }
  push_idle();
  writer.items.push_back({WriteItem::kEoa, spec.vid, {}, {}, 0});
  writer.items.push_back({WriteItem::kClose, spec.vid, {}, {}, 0});
}

int next_vid = 0;

VectorSpec random_spec() {
  VectorSpec spec;
  spec.vid = next_vid;
  next_vid ^= 1;
  spec.segments = random_int(1, 16);
  spec.radius = draw_radius();
  spec.children = random_int(0, 100);
  spec.metric_mode = -1;
  spec.empty_attempts = chance(0.15) ? random_int(1, 2) : 0;
  spec.nearest = chance(0.1);
  if (spec.nearest) spec.empty_attempts = 2;
  return spec;
}

// Hand-over chain: the top segments fill first, then low children climb past them
void queue_hand_over_chain(int vid, int segments) {
  const uint32_t radius = 1600000;
  const uint32_t step = segment_step(radius, segments);
  const int size = 64 / segments;
  writer.items.push_back({WriteItem::kCfg, vid, {false, radius, step, segments}, {}, 0});
  for (int segment = segments - 1; segment >= segments / 2; --segment) {
    for (int entry = 0; entry < size; ++entry) {
      const uint32_t metric = segment == segments - 1 ? radius : step * (segment + 1);
      writer.items.push_back({WriteItem::kChild, vid, {}, random_path(metric), 0});
    }
  }
  for (int child = 0; child < 64; ++child) {
    push_idle();
    writer.items.push_back({WriteItem::kChild, vid, {}, random_path(static_cast<uint32_t>(random_int(0, 3))), 0});
  }
  writer.items.push_back({WriteItem::kEoa, vid, {}, {}, 0});
  writer.items.push_back({WriteItem::kClose, vid, {}, {}, 0});
}

// Children of the top segment only, so the empty lower segments cannot take them
void queue_top_drops(int vid, int segments) {
  const uint32_t radius = 800000;
  const uint32_t step = segment_step(radius, segments);
  writer.items.push_back({WriteItem::kCfg, vid, {false, radius, step, segments}, {}, 0});
  const int size = 64 / segments;
  for (int child = 0; child < size + 5; ++child) {
    const uint32_t metric = segments == 1 ? radius : radius - static_cast<uint32_t>(random_int(0, 2));
    writer.items.push_back({WriteItem::kChild, vid, {}, random_path(metric), 0});
  }
  writer.items.push_back({WriteItem::kEoa, vid, {}, {}, 0});
  writer.items.push_back({WriteItem::kClose, vid, {}, {}, 0});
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
  const uint64_t seed = parse_seed(argc, argv);
  rng.seed(seed);
  for (int index = 1; index < argc; ++index) trace = trace || std::strcmp(argv[index], "+trace") == 0;
  top = std::make_unique<Vtb_pra_asort>(context);
  clear_inputs();
  top->release_bank_i = 0;

  // First access right after reset
  // Start with reset high so that its assertion is an edge for the asynchronous flops
  top->rst_ni = 1;
  top->clk_i = 0;
  top->eval();

  phase = "first cycle after reset";
  reset(5);
  queue_vector({0, 4, 4000, 20, 0, 0, false});
  step(true);
  run_until_quiet();

  // Every segment count
  phase = "segment counts";
  for (int segments = 1; segments <= 16; ++segments) {
    for (int mode = 0; mode < 5; ++mode) {
      VectorSpec spec{next_vid, segments, draw_radius(), random_int(1, 90), mode, 0, false};
      next_vid ^= 1;
      queue_vector(spec);
    }
  }
  run_until_quiet();

  phase = "hand-over chains";
  for (int segments : {2, 3, 5, 8, 16}) {
    queue_hand_over_chain(next_vid, segments);
    next_vid ^= 1;
  }
  run_until_quiet();

  phase = "drops above full segments";
  for (int segments = 1; segments <= 16; ++segments) {
    queue_top_drops(next_vid, segments);
    next_vid ^= 1;
  }
  run_until_quiet();

  phase = "nearest mode";
  for (int index = 0; index < 24; ++index) {
    VectorSpec spec{next_vid, random_int(1, 16), draw_radius(), 1, 0, index % 3, true};
    next_vid ^= 1;
    queue_vector(spec);
  }
  run_until_quiet();

  phase = "empty vectors and retries";
  for (int index = 0; index < 12; ++index) {
    VectorSpec spec{next_vid, random_int(1, 16), draw_radius(), index % 2 ? 0 : random_int(1, 40), -1, index % 3, false};
    next_vid ^= 1;
    queue_vector(spec);
  }
  run_until_quiet();

  // Pressure on the reader: long holds make children of the next vector wait
  phase = "backpressure";
  max_release_delay = 120;
  child_gap_probability = 0.05;
  for (int index = 0; index < 40; ++index) queue_vector(random_spec());
  run_until_quiet();
  max_release_delay = 30;
  child_gap_probability = 0.2;

  phase = "random";
  for (int index = 0; index < 2000; ++index) queue_vector(random_spec());
  run_until_quiet();

  // Reset in mid-traffic, then an access in the first cycle after it
  phase = "reset under traffic";
  for (int round = 0; round < 12; ++round) {
    for (int index = 0; index < 6; ++index) queue_vector(random_spec());
    const int run = random_int(5, 400);
    for (int index = 0; index < run; ++index) step();
    reset(random_int(1, 4));
    next_vid = 0;
    for (int index = 0; index < 4; ++index) queue_vector(random_spec());
    step(true);
    run_until_quiet();
  }

  top->final();
  write_coverage(*context);
  top.reset();
  std::printf("tb_pra_asort: PASS (%ld checks)\n", checks);
  return 0;
}
