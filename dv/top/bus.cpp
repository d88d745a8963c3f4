#include "bus.h"

#include "../wide_bits.h"

namespace top {

namespace {

// pra_apb_req_t: paddr, pprot, psel, penable, pwrite, pwdata, pstrb
constexpr int kStrobeLow = 0;
constexpr int kWdataLow = 4;
constexpr int kWriteLow = 36;
constexpr int kEnableLow = 37;
constexpr int kSelectLow = 38;
constexpr int kAddressLow = 42;

}  // namespace

bool operator==(const LlrBeat& a, const LlrBeat& b) {
  return a.valid == b.valid && a.bytes == b.bytes && a.keep == b.keep && a.last == b.last;
}

bool operator==(const DlBeat& a, const DlBeat& b) {
  return a.valid == b.valid && a.lanes == b.lanes && a.last == b.last;
}

// BIT PACKING
// Struct ports are packed with the first field at the top, so each field is
// placed by its low bit.
void set_field(uint32_t* words, int low, int width, uint64_t value) {
  tb::put_bits(words, low, width, value);
}

uint64_t field(const uint32_t* words, int low, int width) { return tb::get_bits(words, low, width); }

uint64_t pack_apb(const ApbRequest& request) {
  uint64_t value = 0;
  value |= static_cast<uint64_t>(request.strobe & 0xF) << kStrobeLow;
  value |= static_cast<uint64_t>(request.data) << kWdataLow;
  value |= static_cast<uint64_t>(request.write) << kWriteLow;
  value |= static_cast<uint64_t>(request.enable) << kEnableLow;
  value |= static_cast<uint64_t>(request.select) << kSelectLow;
  value |= static_cast<uint64_t>(request.address & 0xFFF) << kAddressLow;
  return value;
}

ApbResponse unpack_apb(uint64_t value) {
  ApbResponse response;
  response.error = value & 1;
  response.data = static_cast<uint32_t>(value >> 1);
  response.ready = (value >> 33) & 1;
  return response;
}

}  // namespace top
