#pragma once

#include <array>
#include <cstdint>
#include <memory>

#include "Vpra_inline.h"
#include "bus.h"
#include "stimulus.h"
#include "verilated.h"

namespace top {

constexpr int kEngines = 4;
constexpr int kStages = 4;
constexpr int kStageLimit = 11;  // Cfg.engine_max_vectors
constexpr int kLoopLimit = 7;  // Cfg.engine_loop_vectors
constexpr int kLargeKLimit = 3;  // with a long vector and one of K above kSlotSurvivors
constexpr int kSlotSurvivors = 43;  // survivors an attempt can hold while it waits for its bank

// Statistic signals of the top, one sample
struct EngineStats {
  std::array<uint64_t, kEngines> vectors{};
  std::array<std::array<uint64_t, kStages>, kEngines> survivors{};
  std::array<std::array<uint64_t, kStages>, kEngines> examined{};
  std::array<std::array<uint64_t, kStages>, kEngines> occupancy{};
  uint64_t rob_max_latency = 0;
};

// Context and vector ports of one engine, raw packed words
struct EnginePorts {
  bool vec_taken = false;
  bool vec_ready = false;
  std::array<uint32_t, 13> vec{};  // pra_vec_t
  uint32_t req_valid = 0;          // per requester
  uint32_t req_ready = 0;
  uint32_t req = 0;                // pra_ctx_req_t per requester
  uint32_t rsp_valid = 0;
  std::array<uint32_t, 25> rsp{};  // pra_ctx_rsp_t
  bool llr_valid = false;
  uint32_t llr_low = 0;            // low word of pra_llr_rec_t
  int in_stages = 0;
};

// Drives pra_inline one clock at a time. Inputs are set, then settle() shows
// the outputs of the cycle, then tick() takes the rising edge.
class Dut {
 public:
  Dut(VerilatedContext* context, uint64_t seed);
  ~Dut();

  void set_reset(bool active);
  void set_apb(const ApbRequest& request);
  void set_rx(const RxBeat* beat);  // nullptr for idle
  void set_llr_ready(bool ready);
  void set_dl_ready(bool ready);

  void settle();
  void tick();

  ApbResponse apb() const;
  bool rx_ready() const;
  LlrBeat llr() const;
  DlBeat dl() const;
  bool irq() const;
  EngineStats stats() const;
  std::array<EnginePorts, kEngines> engine_ports() const;

  long cycle() const { return cycle_; }
  VerilatedContext* context() { return context_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vpra_inline> model_;
  long cycle_ = 0;
};

}  // namespace top
