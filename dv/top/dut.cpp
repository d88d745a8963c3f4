#include "dut.h"

#include "Vpra_inline__Syms.h"
#include "Vpra_inline___024root.h"

namespace top {

namespace {

// BIT PACKING
// Struct ports are packed with the first field at the top, so each field is
// placed by its low bit.
void put_bits(uint32_t* words, int low, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    const int position = low + bit;
    const uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1) {
      words[position / 32] |= mask;
    } else {
      words[position / 32] &= ~mask;
    }
  }
}

uint64_t get_bits(const uint32_t* words, int low, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = low + bit;
    value |= static_cast<uint64_t>((words[position / 32] >> (position % 32)) & 1) << bit;
  }
  return value;
}

// pra_apb_req_t: paddr, pprot, psel, penable, pwrite, pwdata, pstrb
constexpr int kStrobeLow = 0;
constexpr int kWdataLow = 4;
constexpr int kWriteLow = 36;
constexpr int kEnableLow = 37;
constexpr int kSelectLow = 38;
constexpr int kAddressLow = 42;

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

constexpr int kDlValidLow = 1025;

}  // namespace

bool operator==(const LlrBeat& a, const LlrBeat& b) {
  return a.valid == b.valid && a.bytes == b.bytes && a.keep == b.keep && a.last == b.last;
}

Dut::Dut(VerilatedContext* context, uint64_t seed) : context_(context) {
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed % 1000003) + 1);
  model_ = std::make_unique<Vpra_inline>(context_, "TOP");
  model_->clk_i = 0;
  model_->rst_ni = 1;
  model_->apb_req_i = 0;
  for (int word = 0; word < 33; ++word) model_->rx_req_i[word] = 0;
  model_->llr_rsp_i = 0;
  model_->dl_rsp_i = 1;
  model_->eval();
}

Dut::~Dut() { model_->final(); }

void Dut::set_reset(bool active) { model_->rst_ni = active ? 0 : 1; }

void Dut::set_apb(const ApbRequest& request) {
  uint64_t value = 0;
  value |= static_cast<uint64_t>(request.strobe & 0xF) << kStrobeLow;
  value |= static_cast<uint64_t>(request.data) << kWdataLow;
  value |= static_cast<uint64_t>(request.write) << kWriteLow;
  value |= static_cast<uint64_t>(request.enable) << kEnableLow;
  value |= static_cast<uint64_t>(request.select) << kSelectLow;
  value |= static_cast<uint64_t>(request.address & 0xFFF) << kAddressLow;
  model_->apb_req_i = value;
}

void Dut::set_rx(const RxBeat* beat) {
  uint32_t* words = model_->rx_req_i.data();
  if (beat == nullptr) {
    put_bits(words, kRxValidLow, 1, 0);
    return;
  }
  for (int lane = 0; lane < kLanes; ++lane) put_bits(words, kRxDataLow + 32 * lane, 32, beat->lanes[lane]);
  const uint32_t user = (beat->start ? 1u : 0u) | (static_cast<uint32_t>(beat->seq & 0xF) << 1);
  put_bits(words, kRxUserLow, 5, user);
  put_bits(words, kRxLastLow, 1, beat->last);
  put_bits(words, kRxValidLow, 1, 1);
}

void Dut::set_llr_ready(bool ready) { model_->llr_rsp_i = ready; }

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
  const uint64_t value = model_->apb_rsp_o;
  ApbResponse response;
  response.error = value & 1;
  response.data = static_cast<uint32_t>(value >> 1);
  response.ready = (value >> 33) & 1;
  return response;
}

bool Dut::rx_ready() const { return model_->rx_rsp_o & 1; }

LlrBeat Dut::llr() const {
  const uint32_t* words = model_->llr_req_o.data();
  LlrBeat beat;
  beat.valid = get_bits(words, kLlrValidLow, 1);
  beat.last = get_bits(words, kLlrLastLow, 1);
  beat.keep = static_cast<uint32_t>(get_bits(words, kLlrKeepLow, 32));
  for (int byte = 0; byte < kLlrBytes; ++byte) {
    beat.bytes[byte] = static_cast<uint8_t>(get_bits(words, kLlrDataLow + 8 * byte, 8));
  }
  return beat;
}

bool Dut::dl_valid() const { return get_bits(model_->dl_req_o.data(), kDlValidLow, 1); }

bool Dut::irq() const { return model_->irq_o & 1; }

EngineStats Dut::stats() const {
  const Vpra_inline___024root* root = model_->rootp;
  EngineStats stats;
  const uint32_t* vectors = root->pra_inline__DOT__engine_vectors.data();
  const uint32_t* survivors = root->pra_inline__DOT__engine_survivors.data();
  const uint32_t* examined = root->pra_inline__DOT__engine_examined.data();
  const uint32_t* occupancy = root->pra_inline__DOT__engine_occupancy.data();
  for (int engine = 0; engine < kEngines; ++engine) {
    stats.vectors[engine] = vectors[engine];
    for (int stage = 0; stage < kStages; ++stage) {
      const int word = engine * kStages + stage;
      stats.survivors[engine][stage] = survivors[word];
      stats.examined[engine][stage] = examined[word];
      stats.occupancy[engine][stage] = occupancy[word];
    }
  }
  stats.rob_max_latency = root->pra_inline__DOT__rob_max_latency;
  return stats;
}

std::array<EnginePorts, kEngines> Dut::engine_ports() const {
  Vpra_inline__Syms* syms = model_->rootp->vlSymsp;
  std::array<EnginePorts, kEngines> ports;
  auto read = [](const auto& engine, EnginePorts& port) {
    port.vec_taken = engine.vec_valid_i && engine.vec_ready_o;
    port.vec_ready = engine.vec_ready_o;
    for (size_t word = 0; word < port.vec.size(); ++word) port.vec[word] = engine.vec_i[word];
    port.req_valid = engine.ctx_req_valid_o;
    port.req_ready = engine.ctx_req_ready_i;
    port.req = engine.ctx_req_o;
    port.rsp_valid = engine.ctx_rsp_valid_i;
    for (size_t word = 0; word < port.rsp.size(); ++word) port.rsp[word] = engine.ctx_rsp_i[word];
    port.llr_valid = engine.llr_valid_o;
    port.llr_low = engine.llr_rec_o[0];
    port.in_stages = engine.in_stages_o;
  };
  read(syms->TOP__pra_inline__DOT__g_engine__BRA__0__KET____DOT__u_engine, ports[0]);
  read(syms->TOP__pra_inline__DOT__g_engine__BRA__1__KET____DOT__u_engine, ports[1]);
  read(syms->TOP__pra_inline__DOT__g_engine__BRA__2__KET____DOT__u_engine, ports[2]);
  read(syms->TOP__pra_inline__DOT__g_engine__BRA__3__KET____DOT__u_engine, ports[3]);
  return ports;
}

uint64_t field(const uint32_t* words, int low, int width) { return get_bits(words, low, width); }

}  // namespace top
