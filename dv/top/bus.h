#pragma once

#include <array>
#include <cstdint>

namespace top {

constexpr int kLlrBytes = 32;

struct ApbRequest {
  bool select = false;
  bool enable = false;
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strobe = 0xF;
};

struct ApbResponse {
  bool ready = false;
  uint32_t data = 0;
  bool error = false;
};

struct LlrBeat {
  bool valid = false;
  std::array<uint8_t, kLlrBytes> bytes{};
  uint32_t keep = 0;
  bool last = false;
};

bool operator==(const LlrBeat& a, const LlrBeat& b);

constexpr int kDlLanes = 32;

struct DlBeat {
  bool valid = false;
  std::array<uint32_t, kDlLanes> lanes{};  // I low, Q high
  bool last = false;
};

bool operator==(const DlBeat& a, const DlBeat& b);

// Bits low to low + width - 1 of a packed value held in 32-bit words
uint64_t field(const uint32_t* words, int low, int width);
void set_field(uint32_t* words, int low, int width, uint64_t value);

// pra_apb_req_t and pra_apb_rsp_t
uint64_t pack_apb(const ApbRequest& request);
ApbResponse unpack_apb(uint64_t value);

}  // namespace top
