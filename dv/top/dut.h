#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "Vpra_inline.h"
#include "bus.h"
#include "engine_ports.h"
#include "engine_probe.h"
#include "stimulus.h"
#include "verilated.h"

namespace top {

// Statistic signals of the top, one sample
struct EngineStats {
  std::array<uint64_t, kEngines> vectors{};
  std::array<std::array<uint64_t, kStages>, kEngines> survivors{};
  std::array<std::array<uint64_t, kStages>, kEngines> examined{};
  std::array<std::array<uint64_t, kStages>, kEngines> occupancy{};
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
  std::array<EnginePorts, kEngines> engine_ports() const;

  long cycle() const { return cycle_; }
  VerilatedContext* context() { return context_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vpra_inline> model_;
  std::vector<EngineProbe> engines_;
  const VerilatedVar* rob_max_latency_ = nullptr;
  long cycle_ = 0;
};

}  // namespace top
