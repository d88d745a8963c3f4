#include "engine_probe.h"

#include <cstdio>
#include <cstdlib>

#include "verilated_syms.h"

namespace top {

namespace {

constexpr int kWordBits = 32;

[[noreturn]] void missing(const std::string& what) {
  std::printf("FAIL: %s\n", what.c_str());
  std::fflush(stdout);
  std::exit(1);
}

}  // namespace

uint32_t read_word(const VerilatedVar* var, int index) {
  const void* data = var->datap();
  switch (var->vltype()) {
    case VLVT_UINT8:
      return index == 0 ? *static_cast<const uint8_t*>(data) : 0;
    case VLVT_UINT16:
      return index == 0 ? *static_cast<const uint16_t*>(data) : 0;
    case VLVT_UINT32:
      return index == 0 ? *static_cast<const uint32_t*>(data) : 0;
    case VLVT_UINT64: {
      const uint64_t value = *static_cast<const uint64_t*>(data);
      return index == 0 ? static_cast<uint32_t>(value) : index == 1 ? static_cast<uint32_t>(value >> 32) : 0;
    }
    case VLVT_WDATA: {
      const int words = (static_cast<int>(var->entBits()) + kWordBits - 1) / kWordBits;
      return index < words ? static_cast<const uint32_t*>(data)[index] : 0;
    }
    default:
      return 0;
  }
}

EngineScopes find_engines(VerilatedContext* context) {
  static const std::string kRoot = "TOP.";
  static const std::string kFirst = ".u_core.g_engine[0].u_engine";
  EngineScopes scopes;
  for (const auto& entry : *context->scopeNameMap()) {
    const std::string name = entry.first;
    if (name.size() <= kRoot.size() + kFirst.size() || name.compare(0, kRoot.size(), kRoot) != 0) continue;
    if (name.compare(name.size() - kFirst.size(), kFirst.size(), kFirst) != 0) continue;
    if (!scopes.top.empty()) missing("two tops with engines: " + scopes.top + " and " + name);
    scopes.top = name.substr(kRoot.size(), name.size() - kRoot.size() - kFirst.size());
  }
  if (scopes.top.empty()) missing("no engine scope in the model");
  while (context->scopeFind(("TOP." + scopes.top + ".u_core.g_engine[" + std::to_string(scopes.count) + "].u_engine")
                                .c_str()) != nullptr) {
    ++scopes.count;
  }
  return scopes;
}

const VerilatedVar* find_top_word(const VerilatedContext* context, const std::string& top, const char* name) {
  const VerilatedScope* scope = context->scopeFind(("TOP." + top).c_str());
  if (scope == nullptr) return nullptr;
  const VerilatedVar* var = scope->varFind(name);
  if (var == nullptr || var->udims() != 0 || var->entBits() != kWordBits) return nullptr;
  return var;
}

EngineProbe::EngineProbe(const VerilatedContext* context, const std::string& top, int engine)
    : scope_("TOP." + top + ".u_core.g_engine[" + std::to_string(engine) + "].u_engine") {
  vec_valid_ = find(context, "vec_valid_i", 0);
  vec_ready_ = find(context, "vec_ready_o", 0);
  vec_ = find(context, "vec_i", 0);
  req_valid_ = find(context, "ctx_req_valid_o", 0);
  req_ready_ = find(context, "ctx_req_ready_i", 0);
  req_ = find(context, "ctx_req_o", 0);
  rsp_valid_ = find(context, "ctx_rsp_valid_i", 0);
  rsp_ = find(context, "ctx_rsp_i", 0);
  llr_valid_ = find(context, "llr_valid_o", 0);
  llr_rec_ = find(context, "llr_rec_o", 0);
  in_stages_ = find(context, "in_stages_o", 0);
  vectors_ = find(context, "vectors_o", kWordBits);
  survivors_ = find(context, "survivors_o", kStages * kWordBits);
  examined_ = find(context, "examined_o", kStages * kWordBits);
  occupancy_ = find(context, "occupancy_o", kStages * kWordBits);
}

// A width of 0 takes the variable at any width
const VerilatedVar* EngineProbe::find(const VerilatedContext* context, const char* name, int bits) const {
  const VerilatedScope* scope = context->scopeFind(scope_.c_str());
  if (scope == nullptr) missing("no scope " + scope_ + " in the model");
  const VerilatedVar* var = scope->varFind(name);
  if (var == nullptr) missing("no public variable " + std::string(name) + " in " + scope_);
  if (var->udims() != 0 || (bits > 0 && static_cast<int>(var->entBits()) != bits)) {
    missing(scope_ + "." + name + " is not a packed vector of " + std::to_string(bits) + " bits");
  }
  return var;
}

EnginePorts EngineProbe::ports() const {
  EnginePorts port;
  port.vec_ready = read_word(vec_ready_) & 1;
  port.vec_taken = (read_word(vec_valid_) & 1) && port.vec_ready;
  for (size_t word = 0; word < port.vec.size(); ++word) port.vec[word] = read_word(vec_, static_cast<int>(word));
  port.req_valid = read_word(req_valid_);
  port.req_ready = read_word(req_ready_);
  port.req = read_word(req_);
  port.rsp_valid = read_word(rsp_valid_);
  for (size_t word = 0; word < port.rsp.size(); ++word) port.rsp[word] = read_word(rsp_, static_cast<int>(word));
  port.llr_valid = read_word(llr_valid_) & 1;
  port.llr_low = read_word(llr_rec_);
  port.in_stages = static_cast<int>(read_word(in_stages_));
  return port;
}

uint64_t EngineProbe::vectors() const { return read_word(vectors_); }
uint64_t EngineProbe::survivors(int stage) const { return read_word(survivors_, stage); }
uint64_t EngineProbe::examined(int stage) const { return read_word(examined_, stage); }
uint64_t EngineProbe::occupancy(int stage) const { return read_word(occupancy_, stage); }

}  // namespace top
