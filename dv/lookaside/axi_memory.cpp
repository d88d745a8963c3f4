#include "axi_memory.h"

#include <algorithm>
#include <cstdio>

namespace lookaside {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

bool same_address(const AxiRequest& a, const AxiRequest& b, bool write) {
  if (write) {
    return a.aw_id == b.aw_id && a.aw_addr == b.aw_addr && a.aw_len == b.aw_len && a.aw_size == b.aw_size &&
           a.aw_burst == b.aw_burst;
  }
  return a.ar_id == b.ar_id && a.ar_addr == b.ar_addr && a.ar_len == b.ar_len && a.ar_size == b.ar_size &&
         a.ar_burst == b.ar_burst;
}

}  // namespace

AxiMemory::AxiMemory(const MemorySettings& settings, uint64_t seed, MemoryObserver& observer,
                     std::function<void(const std::string&)> fail)
    : settings_(settings), rng_(seed * 0x94d049bb133111ebull + 3), observer_(observer), fail_(std::move(fail)) {}

// BACKDOOR
void AxiMemory::write(uint64_t address, const uint8_t* bytes, size_t count) {
  for (size_t index = 0; index < count; ++index) {
    const uint64_t byte = address + index;
    auto line = lines_.find(byte / kBeatBytes);
    if (line == lines_.end()) line = lines_.emplace(byte / kBeatBytes, Beat{}).first;
    line->second[byte % kBeatBytes] = bytes[index];
  }
}

void AxiMemory::read(uint64_t address, uint8_t* bytes, size_t count) const {
  for (size_t index = 0; index < count; ++index) {
    const uint64_t byte = address + index;
    const auto line = lines_.find(byte / kBeatBytes);
    bytes[index] = line == lines_.end() ? 0 : line->second[byte % kBeatBytes];
  }
}

uint32_t AxiMemory::read32(uint64_t address) const {
  uint8_t bytes[4];
  read(address, bytes, 4);
  return bytes[0] | (bytes[1] << 8) | (bytes[2] << 16) | (static_cast<uint32_t>(bytes[3]) << 24);
}

void AxiMemory::reset() {
  reads_.clear();
  writes_.clear();
  data_.clear();
  responses_.clear();
  r_shown_ = false;
  b_shown_ = false;
  ar_waiting_ = false;
  aw_waiting_ = false;
  w_waiting_ = false;
  reads_in_flight_ = 0;
  writes_in_flight_ = 0;
  read_high_water_ = 0;
  cycles_out_of_reset_ = 0;
}

// SLAVE OUTPUTS
AxiResponse AxiMemory::drive(long cycle) {
  AxiResponse response;
  if (in_reset_) return response;
  response.ar_ready = chance();
  response.aw_ready = chance();
  response.w_ready = chance();

  // Ready on every channel in the first cycle after reset, so that a valid
  // raised there would be a transfer
  if (cycles_out_of_reset_ == 0) {
    response.ar_ready = true;
    response.aw_ready = true;
    response.w_ready = true;
  }

  // A beat once shown stays until it is taken
  if (!r_shown_ && !reads_.empty() && reads_.front().due <= cycle && chance()) {
    Burst& burst = reads_.front();
    const uint64_t address = burst.address + static_cast<uint64_t>(kBeatBytes) * burst.done;
    burst.response = observer_.read_response(address);
    read(address, r_beat_.data(), kBeatBytes);
    r_shown_ = true;
  }
  if (r_shown_) {
    const Burst& burst = reads_.front();
    response.r_valid = true;
    response.r_id = settings_.id;
    response.r_data = r_beat_;
    response.r_resp = burst.response;
    response.r_last = burst.done == burst.beats - 1;
  }

  if (!b_shown_ && !responses_.empty() && responses_.front().due <= cycle && chance()) b_shown_ = true;
  if (b_shown_) {
    response.b_valid = true;
    response.b_id = settings_.id;
    response.b_resp = responses_.front().response;
  }
  return response;
}

// MASTER CHECKS
void AxiMemory::check_address(const char* channel, uint64_t address, int len, int size, int burst, uint32_t id) {
  const std::string where = std::string(channel) + " at " + hex(address);
  const int bytes = (len + 1) * kBeatBytes;
  if (id != settings_.id) fail(where + ": ID " + std::to_string(id) + ", expected " + std::to_string(settings_.id));
  if (size != 6) fail(where + ": size code " + std::to_string(size) + ", expected 6 (64 bytes)");
  if (burst != 1) fail(where + ": burst type " + std::to_string(burst) + ", expected INCR");
  if (bytes > settings_.max_burst_bytes) fail(where + ": " + std::to_string(bytes) + " bytes in one burst");
  if (address % kBeatBytes != 0) fail(where + ": address not 64-byte aligned");
  if (address % 4096 + bytes > 4096) fail(where + ": burst of " + std::to_string(bytes) + " bytes crosses 4 KB");
}

void AxiMemory::check_hold(const AxiRequest& request, long cycle) {
  if (ar_waiting_ && (!request.ar_valid || !same_address(request, last_request_, false))) {
    fail("ARVALID dropped or AR changed before ARREADY");
  }
  if (aw_waiting_ && (!request.aw_valid || !same_address(request, last_request_, true))) {
    fail("AWVALID dropped or AW changed before AWREADY");
  }
  if (w_waiting_ && (!request.w_valid || request.w_data != last_request_.w_data ||
                     request.w_strb != last_request_.w_strb || request.w_last != last_request_.w_last)) {
    fail("WVALID dropped or W changed before WREADY");
  }
  if (request.ar_valid && !ar_waiting_) ar_rise_ = cycle;
  if (request.aw_valid && !aw_waiting_) aw_rise_ = cycle;
}

void AxiMemory::pair_writes(long cycle) {
  while (!writes_.empty() && !data_.empty()) {
    Burst& burst = writes_.front();
    const WriteBeat beat = data_.front();
    data_.pop_front();
    const uint64_t address = burst.address + static_cast<uint64_t>(kBeatBytes) * burst.done;
    if (burst.done == 0) burst.response = observer_.write_response(burst.address);
    if (beat.last != (burst.done == burst.beats - 1)) {
      fail("WLAST " + std::to_string(beat.last) + " on beat " + std::to_string(burst.done) + " of the write burst at " +
           hex(burst.address));
    }

    // A write answered with an error leaves the memory unchanged
    if (burst.response == kOkay) {
      auto line = lines_.find(address / kBeatBytes);
      if (line == lines_.end()) line = lines_.emplace(address / kBeatBytes, Beat{}).first;
      for (int byte = 0; byte < kBeatBytes; ++byte) {
        if ((beat.strobe >> byte) & 1) line->second[byte] = beat.data[byte];
      }
    }
    observer_.write_beat(address, beat.data, beat.strobe);

    if (++burst.done == burst.beats) {
      burst.due = cycle + 1 + static_cast<long>(rng_() % 4);
      responses_.push_back(burst);
      writes_.pop_front();
    }
  }
}

// EDGE
void AxiMemory::edge(const AxiRequest& request, const AxiResponse& response, long cycle) {
  if (in_reset_ || cycles_out_of_reset_ == 0) {
    const char* when = in_reset_ ? "in reset" : "in the first cycle after reset";
    if (request.ar_valid || request.aw_valid || request.w_valid) fail(std::string("AXI valid high ") + when);
    if (request.r_ready || request.b_ready) fail(std::string("RREADY or BREADY high ") + when);
    if (!in_reset_) ++cycles_out_of_reset_;
    last_request_ = request;
    return;
  }
  if (!request.r_ready) fail("RREADY low outside reset");
  if (!request.b_ready) fail("BREADY low outside reset");
  check_hold(request, cycle);

  // AR and R
  if (request.ar_valid && response.ar_ready) {
    check_address("AR", request.ar_addr, request.ar_len, request.ar_size, request.ar_burst, request.ar_id);
    Burst burst;
    burst.address = request.ar_addr;
    burst.beats = request.ar_len + 1;
    burst.due = cycle + settings_.latency;
    reads_.push_back(burst);
    ++reads_in_flight_;
    ++read_bursts_;
    observer_.read_burst(burst.address, burst.beats, ar_rise_);
  }
  if (response.r_valid && request.r_ready) {
    Burst& burst = reads_.front();
    const uint64_t address = burst.address + static_cast<uint64_t>(kBeatBytes) * burst.done;
    observer_.read_beat(address, response.r_resp, response.r_last);
    r_shown_ = false;
    if (++burst.done == burst.beats) {
      reads_.pop_front();
      --reads_in_flight_;
    }
  }
  read_high_water_ = std::max(read_high_water_, reads_in_flight_);

  // AW, W and B
  if (request.aw_valid && response.aw_ready) {
    check_address("AW", request.aw_addr, request.aw_len, request.aw_size, request.aw_burst, request.aw_id);
    Burst burst;
    burst.address = request.aw_addr;
    burst.beats = request.aw_len + 1;
    writes_.push_back(burst);
    ++writes_in_flight_;
    ++write_bursts_;
    observer_.write_burst(burst.address, burst.beats, aw_rise_);
  }
  if (request.w_valid && response.w_ready) data_.push_back({request.w_data, request.w_strb, request.w_last});
  pair_writes(cycle);
  if (response.b_valid && request.b_ready) {
    const Burst burst = responses_.front();
    responses_.pop_front();
    b_shown_ = false;
    --writes_in_flight_;
    observer_.write_done(burst.address, burst.response);
  }

  ar_waiting_ = request.ar_valid && !response.ar_ready;
  aw_waiting_ = request.aw_valid && !response.aw_ready;
  w_waiting_ = request.w_valid && !response.w_ready;
  last_request_ = request;
}

}  // namespace lookaside
