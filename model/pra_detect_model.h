#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "pra_qam.h"
#include "pra_types.h"

namespace pra {

constexpr int kPsBlocks = 8;
constexpr int kPskUnits = 2 * kPsBlocks;
constexpr int kBankDepth = 64;
constexpr uint32_t kMetricMax = (1u << 24) - 1;

// A stored path: u8.16 metric and 8-bit symbol indices by depth
struct Path {
  uint32_t metric = 0;
  std::array<uint8_t, kMaxLayers> sym{};
};

inline bool operator==(const Path& a, const Path& b) { return a.metric == b.metric && a.sym == b.sym; }

// pra_stage_vec_t
struct StageVec {
  bool root = false;
  bool nearest = false;
  int depth = 0;
  Qam qam = Qam::kQpsk;
  CplxFx zt;                                  // s4.19
  std::array<CplxFx, kMaxLayers> row{};       // l[depth][0..depth], s1.22
  uint32_t radius = 0;                        // current radius of the attempt
};

// pra_sort_cfg_t
struct SortCfg {
  bool nearest = false;
  uint32_t radius = 0;
  uint32_t seg_step = 0;
  int segments = 16;
};

// PC BLOCK
// Values the PC block forms once per survivor
struct PcTerms {
  CplxFx pc;          // s5.18
  CplxFx q;           // l_tt * Pc, 18 fraction bits
  int64_t pc2 = 0;    // 16 fraction bits
  int64_t l2 = 0;     // l_tt^2, 20 fraction bits
  int64_t ltt = 0;    // s1.22
  int64_t magnitude = 0;  // CORDIC |Pc|, u6.12
  int64_t angle = 0;      // CORDIC angle, 2^16 a turn
  Point nearest;
};

PcTerms pc_block(const StageVec& vec, const Path& survivor);
int64_t ring_term(const PcTerms& terms, int rho2);
uint32_t child_metric(const PcTerms& terms, uint32_t parent_metric, Point point);
Point nearest_point(const PcTerms& terms, Qam qam);

// RING SEARCH
void cordic(PcTerms& terms);
int first_outer_ring(const PcTerms& terms, Qam qam);
bool ring_reached(const PcTerms& terms, Qam qam, int ring, uint32_t parent_metric, uint32_t radius);
int ring_start(const PcTerms& terms, Qam qam, int ring);

// EXTENSION
struct Examined {
  Point point;
  uint32_t metric = 0;
  bool passed = false;
};

// One PSK unit's examined points for a survivor, in examination order
std::vector<Examined> psk_walk(const PcTerms& terms, const StageVec& vec, uint32_t parent_metric,
                               const std::vector<int>& rings, bool stop_at_unreached);

// Work of one PS block in one attempt
struct BlockLoad {
  int examined = 0;
  int survivors = 0;
};

struct ExtendResult {
  std::array<std::vector<Path>, kPsBlocks> children;  // per PS block, in emission order
  int passed = 0;
  int examined = 0;
  std::array<BlockLoad, kPsBlocks> load{};
};

// One attempt of pra_extend over the fetched survivors
ExtendResult extend_attempt(const StageVec& vec, const std::vector<Path>& survivors);

// SORTER
class Sorter {
 public:
  void clear();
  void configure(const SortCfg& cfg);

  // Returns the segment (0-based) the child went to, or -1 when dropped
  int place(const Path& child);

  int segments() const { return cfg_.segments; }
  int segment_size() const { return kBankDepth / cfg_.segments; }
  int count(int segment) const { return static_cast<int>(entries_[segment].size()); }
  const Path& at(int segment, int index) const { return entries_[segment][index]; }
  int nominal_segment(uint32_t metric) const;
  uint64_t threshold(int segment) const;  // upper bound of segment (0-based)
  uint32_t radius() const { return radius_; }
  uint32_t seg_step() const { return step_; }
  int drops() const { return drops_; }
  int stored() const;

 private:
  SortCfg cfg_;
  uint32_t radius_ = 0;
  uint32_t step_ = 0;
  int drops_ = 0;
  std::array<std::vector<Path>, kMaxSegments> entries_{};
};

uint32_t seg_recip(int segments);
uint32_t segment_step(uint32_t radius, int segments);
uint32_t sat_metric(uint64_t value);

// FETCH
struct FetchRef {
  int bank = 0;
  int segment = 0;
  int index = 0;
};

std::vector<FetchRef> fetch_order(const std::array<Sorter, kPsBlocks>& banks, int k);
std::vector<Path> fetch_paths(const std::array<Sorter, kPsBlocks>& banks, int k);

// LLR UNIT
struct LlrResult {
  LlrRecord record;
  std::vector<uint8_t> hard_bits;  // best leaf, same order as the LLRs
  Path best;
  int leaves = 0;
};

LlrResult llr_unit(const Context& ctx, const std::vector<Path>& leaves, uint32_t radius);

// WHOLE VECTOR
constexpr int kMaxAttempts = 3;  // first, retry, fallback

struct StageStats {
  int fetched = 0;   // survivors sent to the PC block, every attempt
  int examined = 0;
  int attempts = 0;
  std::array<int, kMaxAttempts> attempt_fetched{};
  std::array<std::array<BlockLoad, kPsBlocks>, kMaxAttempts> load{};
  int passed = 0;
  int stored = 0;
  int dropped = 0;
  int retries = 0;
  int fallbacks = 0;
};

struct DetectResult {
  LlrResult llr;
  std::array<StageStats, kMaxLayers> stages{};  // by depth
  uint32_t radius = 0;  // final current radius
  bool nearest = false;
};

StageVec stage_vec(const Context& ctx, const Vector& vec, int depth, uint32_t radius);
DetectResult detect(const Context& ctx, const Vector& vec);

}  // namespace pra
