#pragma once

#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "Vpra_lookaside.h"
#include "axi_memory.h"
#include "bus.h"
#include "engine_ports.h"
#include "engine_probe.h"
#include "verilated.h"

namespace lookaside {

constexpr int kEngines = 4;

// Drives pra_lookaside one clock at a time. Inputs are set, then settle()
// shows the outputs of the cycle, then tick() takes the rising edge.
class Dut {
 public:
  Dut(VerilatedContext* context, uint64_t seed);
  ~Dut();

  void set_reset(bool active);
  void set_apb(const top::ApbRequest& request);
  void set_axi(const AxiResponse& response);

  void settle();
  void tick();

  top::ApbResponse apb() const;
  AxiRequest axi() const;
  bool irq() const;

  // Vectors completed per engine, from the engine ports
  std::array<uint64_t, kEngines> engine_counts() const;
  std::array<top::EnginePorts, kEngines> engine_ports() const;

  long cycle() const { return cycle_; }
  VerilatedContext* context() { return context_; }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vpra_lookaside> model_;
  std::vector<top::EngineProbe> engines_;
  long cycle_ = 0;
};

}  // namespace lookaside
