// Transaction types shared by the group-pipeline and detection models.
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace pra {

constexpr int kMaxRx = 64;
constexpr int kMaxLayers = 8;
constexpr int kMaxK = 64;
constexpr int kMaxSegments = 16;
constexpr int kMaxGroupSize = 16;
constexpr int kMaxBits = 64;

enum class Qam : uint8_t { kQpsk = 0, k16 = 1, k64 = 2, k256 = 3 };
enum class Fill : uint8_t { kClamped = 0, kWorst = 1 };

inline int qam_bits(Qam q) { return 2 * (static_cast<int>(q) + 1); }

// Job fields as firmware writes them (raw register encodings)
struct Job {
  uint8_t seq = 0;
  bool downlink = false;
  int n_rx = 64;
  int n_layers = 4;
  std::array<Qam, kMaxLayers> qam{};  // per original layer
  int k = 32;
  int segments = 16;
  uint16_t alpha = 64;     // u8.8
  uint32_t n0 = 0;         // u0.32, sample units squared
  uint16_t gain = 4096;    // u4.12
  int group_size = 16;
  bool mmse = false;
  Fill fill = Fill::kClamped;
};

struct Cplx16 {
  int16_t re = 0;
  int16_t im = 0;
};

// Raw fixed-point integers with the formats of the RTL package
struct CplxFx {
  int64_t re = 0;
  int64_t im = 0;
};

// A loaded context: what the engines and LLR units read for a group
struct Context {
  Job job;
  int exp = 0;                 // block exponent, even
  bool rank_deficient = false;
  std::array<int, kMaxLayers> perm{};  // depth -> original layer
  uint32_t radius = 0;         // u8.16
  uint32_t seg_step = 0;       // u8.16
  uint16_t scale_mant = 0;     // LLR scale mantissa
  int scale_exp = 0;           // value = mant * 2^(exp - 15)
  std::array<uint32_t, kMaxLayers> bias{};          // u8.16, by depth
  std::array<std::array<CplxFx, kMaxLayers>, kMaxLayers> l{};  // s1.22, [depth][depth]
  std::array<std::array<CplxFx, kMaxLayers>, kMaxLayers> m{};  // s8.23, [depth][depth]
};

// One whitened RE as dispatch hands it to an engine
struct Vector {
  std::array<CplxFx, kMaxLayers> z{};  // s4.19, by depth
  int re = 0;
  bool last = false;
};

// One RE's LLRs in original layer and bit order
struct LlrRecord {
  std::vector<int8_t> llr;
  int re = 0;
  bool last = false;
};

}  // namespace pra
