#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <unordered_map>

namespace lookaside {

constexpr int kBeatBytes = 64;
constexpr int kOkay = 0;
constexpr int kSlvErr = 2;
constexpr int kDecErr = 3;

using Beat = std::array<uint8_t, kBeatBytes>;

// Master outputs of pra_axi_req_t
struct AxiRequest {
  bool aw_valid = false;
  uint32_t aw_id = 0;
  uint64_t aw_addr = 0;
  int aw_len = 0;
  int aw_size = 0;
  int aw_burst = 0;
  bool w_valid = false;
  Beat w_data{};
  uint64_t w_strb = 0;
  bool w_last = false;
  bool b_ready = false;
  bool ar_valid = false;
  uint32_t ar_id = 0;
  uint64_t ar_addr = 0;
  int ar_len = 0;
  int ar_size = 0;
  int ar_burst = 0;
  bool r_ready = false;
};

// Slave outputs of pra_axi_rsp_t
struct AxiResponse {
  bool aw_ready = false;
  bool w_ready = false;
  bool b_valid = false;
  uint32_t b_id = 0;
  int b_resp = kOkay;
  bool ar_ready = false;
  bool r_valid = false;
  uint32_t r_id = 0;
  Beat r_data{};
  int r_resp = kOkay;
  bool r_last = false;
};

// What the memory reports to the bench, and the error responses it asks for
class MemoryObserver {
 public:
  virtual ~MemoryObserver() = default;
  virtual void read_burst(uint64_t address, int beats, long first_valid) = 0;
  virtual int read_response(uint64_t address) = 0;
  virtual void read_beat(uint64_t address, int response, bool last) = 0;
  virtual void write_burst(uint64_t address, int beats, long first_valid) = 0;
  virtual void write_beat(uint64_t address, const Beat& data, uint64_t strobe) = 0;
  virtual int write_response(uint64_t address) = 0;
  virtual void write_done(uint64_t address, int response) = 0;
};

struct MemorySettings {
  int stall = 0;    // percent of cycles each channel stalls
  int latency = 1;  // cycles from AR to the first R beat
  int max_burst_bytes = 256;
  uint32_t id = 0;  // the only ARID and AWID allowed
};

// AXI4 slave memory with random stalls on all five channels. It checks the
// master side of every handshake and counts read bursts in flight.
class AxiMemory {
 public:
  AxiMemory(const MemorySettings& settings, uint64_t seed, MemoryObserver& observer,
            std::function<void(const std::string&)> fail);

  // Backdoor
  void write(uint64_t address, const uint8_t* bytes, size_t count);
  void read(uint64_t address, uint8_t* bytes, size_t count) const;
  uint32_t read32(uint64_t address) const;

  // Slave outputs of the coming cycle, then the edge with the master outputs
  AxiResponse drive(long cycle);
  void edge(const AxiRequest& request, const AxiResponse& response, long cycle);

  // Interconnect reset: every transaction in flight is forgotten
  void reset();
  void set_reset(bool active) { in_reset_ = active; }

  int reads_in_flight() const { return reads_in_flight_; }
  int read_high_water() const { return read_high_water_; }
  int writes_in_flight() const { return writes_in_flight_; }
  long read_bursts() const { return read_bursts_; }
  long write_bursts() const { return write_bursts_; }
  void clear_high_water() { read_high_water_ = reads_in_flight_; }

 private:
  struct Burst {
    uint64_t address = 0;
    int beats = 0;
    int done = 0;
    long due = 0;  // cycle from which beats may be returned
    int response = kOkay;
  };
  struct WriteBeat {
    Beat data{};
    uint64_t strobe = 0;
    bool last = false;
  };

  bool chance() { return static_cast<int>(rng_() % 100) >= settings_.stall; }
  void check_address(const char* channel, uint64_t address, int len, int size, int burst, uint32_t id);
  void check_hold(const AxiRequest& request, long cycle);
  void pair_writes(long cycle);
  void fail(const std::string& text) { fail_(text); }

  MemorySettings settings_;
  std::mt19937_64 rng_;
  MemoryObserver& observer_;
  std::function<void(const std::string&)> fail_;
  std::unordered_map<uint64_t, Beat> lines_;

  std::deque<Burst> reads_;
  std::deque<Burst> writes_;  // AW taken, data pending
  std::deque<WriteBeat> data_;
  std::deque<Burst> responses_;
  bool r_shown_ = false;  // R or B valid must stay up until taken
  bool b_shown_ = false;
  Beat r_beat_{};

  // Master valid hold
  AxiRequest last_request_;
  bool ar_waiting_ = false;
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
  long ar_rise_ = 0;
  long aw_rise_ = 0;

  bool in_reset_ = false;
  int cycles_out_of_reset_ = 0;
  int reads_in_flight_ = 0;
  int read_high_water_ = 0;
  int writes_in_flight_ = 0;
  long read_bursts_ = 0;
  long write_bursts_ = 0;
};

}  // namespace lookaside
