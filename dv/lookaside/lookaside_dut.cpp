#include "lookaside_dut.h"

#include <initializer_list>
#include <map>
#include <string>

namespace lookaside {

namespace {

// Low bit of every field of a packed struct, listed from the top field down
std::map<std::string, int> layout(std::initializer_list<std::pair<const char*, int>> fields) {
  int low = 0;
  for (const auto& item : fields) low += item.second;
  std::map<std::string, int> lows;
  for (const auto& item : fields) {
    low -= item.second;
    lows[item.first] = low;
  }
  return lows;
}

const std::map<std::string, int>& request_layout() {
  static const std::map<std::string, int> lows = layout({
      {"awid", 4},   {"awaddr", 64}, {"awlen", 8},  {"awsize", 3},   {"awburst", 2},  {"awvalid", 1},
      {"wdata", 512}, {"wstrb", 64}, {"wlast", 1},  {"wvalid", 1},   {"bready", 1},   {"arid", 4},
      {"araddr", 64}, {"arlen", 8},  {"arsize", 3}, {"arburst", 2},  {"arvalid", 1},  {"rready", 1},
  });
  return lows;
}

const std::map<std::string, int>& response_layout() {
  static const std::map<std::string, int> lows = layout({
      {"awready", 1}, {"wready", 1}, {"bid", 4},   {"bresp", 2}, {"bvalid", 1}, {"arready", 1},
      {"rid", 4},     {"rdata", 512}, {"rresp", 2}, {"rlast", 1}, {"rvalid", 1},
  });
  return lows;
}

}  // namespace

Dut::Dut(VerilatedContext* context, uint64_t seed) : context_(context) {
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed % 1000003) + 1);
  model_ = std::make_unique<Vpra_lookaside>(context_, "TOP");
  model_->clk_i = 0;
  model_->rst_ni = 1;
  model_->apb_req_i = 0;
  set_axi(AxiResponse{});
  model_->eval();

  for (int engine = 0; engine < kEngines; ++engine) engines_.emplace_back(context_, "pra_lookaside", engine);
}

Dut::~Dut() { model_->final(); }

void Dut::set_reset(bool active) { model_->rst_ni = active ? 0 : 1; }

void Dut::set_apb(const top::ApbRequest& request) { model_->apb_req_i = top::pack_apb(request); }

void Dut::set_axi(const AxiResponse& response) {
  static const std::map<std::string, int>& low = response_layout();
  static const int data_low = low.at("rdata");
  uint32_t* words = model_->axi_rsp_i.data();
  top::set_field(words, low.at("awready"), 1, response.aw_ready);
  top::set_field(words, low.at("wready"), 1, response.w_ready);
  top::set_field(words, low.at("bid"), 4, response.b_id);
  top::set_field(words, low.at("bresp"), 2, response.b_resp);
  top::set_field(words, low.at("bvalid"), 1, response.b_valid);
  top::set_field(words, low.at("arready"), 1, response.ar_ready);
  top::set_field(words, low.at("rid"), 4, response.r_id);
  for (int byte = 0; byte < kBeatBytes; ++byte) {
    top::set_field(words, data_low + 8 * byte, 8, response.r_data[byte]);
  }
  top::set_field(words, low.at("rresp"), 2, response.r_resp);
  top::set_field(words, low.at("rlast"), 1, response.r_last);
  top::set_field(words, low.at("rvalid"), 1, response.r_valid);
}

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

top::ApbResponse Dut::apb() const { return top::unpack_apb(model_->apb_rsp_o); }

AxiRequest Dut::axi() const {
  static const std::map<std::string, int>& low = request_layout();
  static const int data_low = low.at("wdata");
  const uint32_t* words = model_->axi_req_o.data();
  auto get = [&](const char* name, int width) { return top::field(words, low.at(name), width); };
  AxiRequest request;
  request.aw_id = static_cast<uint32_t>(get("awid", 4));
  request.aw_addr = get("awaddr", 64);
  request.aw_len = static_cast<int>(get("awlen", 8));
  request.aw_size = static_cast<int>(get("awsize", 3));
  request.aw_burst = static_cast<int>(get("awburst", 2));
  request.aw_valid = get("awvalid", 1);
  for (int byte = 0; byte < kBeatBytes; ++byte) {
    request.w_data[byte] = static_cast<uint8_t>(top::field(words, data_low + 8 * byte, 8));
  }
  request.w_strb = get("wstrb", 64);
  request.w_last = get("wlast", 1);
  request.w_valid = get("wvalid", 1);
  request.b_ready = get("bready", 1);
  request.ar_id = static_cast<uint32_t>(get("arid", 4));
  request.ar_addr = get("araddr", 64);
  request.ar_len = static_cast<int>(get("arlen", 8));
  request.ar_size = static_cast<int>(get("arsize", 3));
  request.ar_burst = static_cast<int>(get("arburst", 2));
  request.ar_valid = get("arvalid", 1);
  request.r_ready = get("rready", 1);
  return request;
}

bool Dut::irq() const { return model_->irq_o & 1; }

std::array<uint64_t, kEngines> Dut::engine_counts() const {
  std::array<uint64_t, kEngines> counts{};
  for (int engine = 0; engine < kEngines; ++engine) counts[engine] = engines_[engine].vectors();
  return counts;
}

std::array<top::EnginePorts, kEngines> Dut::engine_ports() const {
  std::array<top::EnginePorts, kEngines> ports;
  for (int engine = 0; engine < kEngines; ++engine) ports[engine] = engines_[engine].ports();
  return ports;
}

}  // namespace lookaside
