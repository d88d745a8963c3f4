#pragma once

#include <array>
#include <cstdint>
#include <string>

#include "engine_ports.h"
#include "verilated.h"

class VerilatedVar;

namespace top {

// Reads the ports of one pra_engine instance through its Verilator scope.
// The engine runs as RTL in the netlist of a top as well, and a netlist names
// the instance with the same path, so both builds find it by name.
class EngineProbe {
 public:
  EngineProbe(const VerilatedContext* context, const std::string& top, int engine);

  EnginePorts ports() const;
  uint64_t vectors() const;
  uint64_t survivors(int stage) const;
  uint64_t examined(int stage) const;
  uint64_t occupancy(int stage) const;

 private:
  const VerilatedVar* find(const VerilatedContext* context, const char* name, int bits) const;

  std::string scope_;

  // PORTS
  const VerilatedVar* vec_valid_ = nullptr;
  const VerilatedVar* vec_ready_ = nullptr;
  const VerilatedVar* vec_ = nullptr;
  const VerilatedVar* req_valid_ = nullptr;
  const VerilatedVar* req_ready_ = nullptr;
  const VerilatedVar* req_ = nullptr;
  const VerilatedVar* rsp_valid_ = nullptr;
  const VerilatedVar* rsp_ = nullptr;
  const VerilatedVar* llr_valid_ = nullptr;
  const VerilatedVar* llr_rec_ = nullptr;
  const VerilatedVar* in_stages_ = nullptr;

  // STATISTICS
  const VerilatedVar* vectors_ = nullptr;
  const VerilatedVar* survivors_ = nullptr;
  const VerilatedVar* examined_ = nullptr;
  const VerilatedVar* occupancy_ = nullptr;
};

// Instance path of the top whose engines sit at u_core.g_engine[i].u_engine
// below it, without the leading TOP, and the number of engines found there
struct EngineScopes {
  std::string top;
  int count = 0;
};
EngineScopes find_engines(VerilatedContext* context);

// A 32-bit variable of the top's own scope, or nullptr where the build lacks
// it. A netlist keeps no statistic that drives no port.
const VerilatedVar* find_top_word(const VerilatedContext* context, const std::string& top, const char* name);

// Word index of a variable, 0 above its width
uint32_t read_word(const VerilatedVar* var, int index = 0);

}  // namespace top
