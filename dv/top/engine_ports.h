#pragma once

#include <array>
#include <cstdint>

namespace top {

// Engines a build can have (pra_pkg::MaxEngines). Arrays are sized for it, and
// the engines of a build are those its model holds.
constexpr int kMaxEngines = 4;
constexpr int kStages = 4;
constexpr int kStageLimit = 11;  // Cfg.engine_max_vectors
constexpr int kLoopLimit = 7;  // Cfg.engine_loop_vectors
constexpr int kLargeKLimit = 3;  // with a long vector and one of K above kSlotSurvivors
constexpr int kSlotSurvivors = 43;  // survivors an attempt can hold while it waits for its bank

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

}  // namespace top
