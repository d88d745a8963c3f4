#include "dut.h"

#include <cstdio>
#include <cstdlib>

namespace top {

namespace {

// pra_axis_rx_req_t: tvalid, tdata, tuser, tlast
constexpr int kRxLastLow = 0;
constexpr int kRxUserLow = 1;
constexpr int kRxDataLow = 6;
constexpr int kRxValidLow = 1030;

// pra_axis_llr_req_t: tvalid, tdata, tkeep, tlast
constexpr int kLlrLastLow = 0;
constexpr int kLlrKeepLow = 1;
constexpr int kLlrDataLow = 33;
constexpr int kLlrValidLow = 289;

// pra_axis_dl_req_t: tvalid, tdata, tlast
constexpr int kDlLastLow = 0;
constexpr int kDlDataLow = 1;
constexpr int kDlValidLow = 1025;

}  // namespace

Dut::Dut(VerilatedContext* context, uint64_t seed) : context_(context) {
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed % 1000003) + 1);
  model_ = std::make_unique<PRA_HARNESS_TOP>(context_, "TOP");
  model_->clk_i = 0;
  model_->rst_ni = 1;
  model_->apb_req_i = 0;
  for (int word = 0; word < 33; ++word) model_->rx_req_i[word] = 0;
  model_->llr_rsp_i = 0;
  model_->dl_rsp_i = 1;
  model_->eval();

  // ENGINE SCOPES
  const EngineScopes scopes = find_engines(context_);
  if (scopes.count > kMaxEngines) {
    std::printf("FAIL: %d engines under %s, more than %d\n", scopes.count, scopes.top.c_str(), kMaxEngines);
    std::exit(1);
  }
  for (int engine = 0; engine < scopes.count; ++engine) engines_.emplace_back(context_, scopes.top, engine);
  rob_max_latency_ = find_top_word(context_, scopes.top, "rob_max_latency");
}

Dut::~Dut() { model_->final(); }

void Dut::set_reset(bool active) { model_->rst_ni = active ? 0 : 1; }

void Dut::set_apb(const ApbRequest& request) {
  model_->apb_req_i = pack_apb(request);
}

void Dut::set_rx(const RxBeat* beat) {
  uint32_t* words = model_->rx_req_i.data();
  if (beat == nullptr) {
    set_field(words, kRxValidLow, 1, 0);
    return;
  }
  for (int lane = 0; lane < kLanes; ++lane) set_field(words, kRxDataLow + 32 * lane, 32, beat->lanes[lane]);
  const uint32_t user = (beat->start ? 1u : 0u) | (static_cast<uint32_t>(beat->seq & 0xF) << 1);
  set_field(words, kRxUserLow, 5, user);
  set_field(words, kRxLastLow, 1, beat->last);
  set_field(words, kRxValidLow, 1, 1);
}

void Dut::set_llr_ready(bool ready) { model_->llr_rsp_i = ready; }

void Dut::set_dl_ready(bool ready) { model_->dl_rsp_i = ready; }

void Dut::settle() {
  model_->clk_i = 0;
  model_->eval();
}

void Dut::tick() {
  model_->clk_i = 1;
  model_->eval();
  context_->timeInc(1);
  model_->clk_i = 0;
  model_->eval();
  context_->timeInc(1);
  ++cycle_;
}

ApbResponse Dut::apb() const {
  return unpack_apb(model_->apb_rsp_o);
}

bool Dut::rx_ready() const { return model_->rx_rsp_o & 1; }

LlrBeat Dut::llr() const {
  const uint32_t* words = model_->llr_req_o.data();
  LlrBeat beat;
  beat.valid = field(words, kLlrValidLow, 1);
  beat.last = field(words, kLlrLastLow, 1);
  beat.keep = static_cast<uint32_t>(field(words, kLlrKeepLow, 32));
  for (int byte = 0; byte < kLlrBytes; ++byte) {
    beat.bytes[byte] = static_cast<uint8_t>(field(words, kLlrDataLow + 8 * byte, 8));
  }
  return beat;
}

DlBeat Dut::dl() const {
  const uint32_t* words = model_->dl_req_o.data();
  DlBeat beat;
  beat.valid = field(words, kDlValidLow, 1);
  beat.last = field(words, kDlLastLow, 1);
  for (int lane = 0; lane < kLanes; ++lane) {
    beat.lanes[lane] = static_cast<uint32_t>(field(words, kDlDataLow + 32 * lane, 32));
  }
  return beat;
}

bool Dut::irq() const { return model_->irq_o & 1; }

EngineStats Dut::stats() const {
  EngineStats stats;
  for (int engine = 0; engine < engines(); ++engine) {
    const EngineProbe& probe = engines_[engine];
    stats.vectors[engine] = probe.vectors();
    for (int stage = 0; stage < kStages; ++stage) {
      stats.survivors[engine][stage] = probe.survivors(stage);
      stats.examined[engine][stage] = probe.examined(stage);
      stats.occupancy[engine][stage] = probe.occupancy(stage);
    }
  }
  stats.has_rob_max_latency = rob_max_latency_ != nullptr;
  if (stats.has_rob_max_latency) stats.rob_max_latency = read_word(rob_max_latency_);
  return stats;
}

std::array<EnginePorts, kMaxEngines> Dut::engine_ports() const {
  std::array<EnginePorts, kMaxEngines> ports;
  for (int engine = 0; engine < engines(); ++engine) ports[engine] = engines_[engine].ports();
  return ports;
}

}  // namespace top
