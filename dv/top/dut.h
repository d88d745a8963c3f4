#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "bus.h"
#include "engine_ports.h"
#include "engine_probe.h"
#include "stimulus.h"
#include "verilated.h"

// The build names its verilated top (PRA_HARNESS_TOP), pra_inline or a
// wrapper that fixes its Cfg, and the ports are the same in both
#define PRA_QUOTE(text) #text
#define PRA_HEADER_OF(name) PRA_QUOTE(name.h)
#include PRA_HEADER_OF(PRA_HARNESS_TOP)

namespace top {

// Statistic signals of the top, one sample
struct EngineStats {
  std::array<uint64_t, kMaxEngines> vectors{};
  std::array<std::array<uint64_t, kStages>, kMaxEngines> survivors{};
  std::array<std::array<uint64_t, kStages>, kMaxEngines> examined{};
  std::array<std::array<uint64_t, kStages>, kMaxEngines> occupancy{};
  uint64_t rob_max_latency = 0;
  bool has_rob_max_latency = false;  // not kept in a netlist of the top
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
  std::array<EnginePorts, kMaxEngines> engine_ports() const;
  int engines() const { return static_cast<int>(engines_.size()); }  // engine instances in the model

  long cycle() const { return cycle_; }
  VerilatedContext* context() { return context_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<PRA_HARNESS_TOP> model_;
  std::vector<EngineProbe> engines_;
  const VerilatedVar* rob_max_latency_ = nullptr;
  long cycle_ = 0;
};

}  // namespace top
