#include <cstdio>
#include <string>
#include <vector>

#include "axi_memory.h"

using namespace lookaside;

namespace {

int failures = 0;

void expect(bool condition, const std::string& text) {
  if (condition) return;
  ++failures;
  std::printf("FAIL: %s\n", text.c_str());
}

class Recorder : public MemoryObserver {
 public:
  void read_burst(uint64_t, int, long) override { ++read_bursts; }
  int read_response(uint64_t address) override { return address == error_address ? kSlvErr : kOkay; }
  void read_beat(uint64_t address, int response, bool last) override {
    beats.push_back(address);
    responses.push_back(response);
    lasts.push_back(last);
  }
  void write_burst(uint64_t, int, long) override {}
  void write_beat(uint64_t, const Beat&, uint64_t) override {}
  int write_response(uint64_t address) override { return address == error_address ? kDecErr : kOkay; }
  void write_done(uint64_t, int response) override { write_responses.push_back(response); }

  uint64_t error_address = ~0ull;
  int read_bursts = 0;
  std::vector<uint64_t> beats;
  std::vector<int> responses;
  std::vector<bool> lasts;
  std::vector<int> write_responses;
};

struct Harness {
  Harness(int stall, int latency) : memory({stall, latency, 256, 0}, 7, recorder, [this](const std::string& text) {
    complaints.push_back(text);
  }) {}

  // One cycle: slave outputs, then the edge with the given master outputs
  AxiResponse cycle(const AxiRequest& request) {
    const AxiResponse response = memory.drive(now);
    memory.edge(request, response, now);
    ++now;
    return response;
  }

  void leave_reset() {
    memory.set_reset(true);
    cycle(AxiRequest{});
    memory.set_reset(false);
    cycle(AxiRequest{});
  }

  bool complained(const std::string& part) const {
    for (const std::string& text : complaints) {
      if (text.find(part) != std::string::npos) return true;
    }
    return false;
  }

  Recorder recorder;
  AxiMemory memory;
  std::vector<std::string> complaints;
  long now = 0;
};

AxiRequest idle() {
  AxiRequest request;
  request.r_ready = true;
  request.b_ready = true;
  return request;
}

AxiRequest read_request(uint64_t address, int len) {
  AxiRequest request = idle();
  request.ar_valid = true;
  request.ar_addr = address;
  request.ar_len = len;
  request.ar_size = 6;
  request.ar_burst = 1;
  return request;
}

// Reads under stalls return the backdoor data in order, no earlier than the latency
void reads_in_order() {
  Harness bench(30, 12);
  std::vector<uint8_t> pattern(1024);
  for (size_t byte = 0; byte < pattern.size(); ++byte) pattern[byte] = static_cast<uint8_t>(byte * 7 + 1);
  bench.memory.write(0x10000, pattern.data(), pattern.size());
  bench.leave_reset();

  long issued = -1;
  int sent = 0;
  std::vector<Beat> data;
  long first_beat = -1;
  while (data.size() < 16 && bench.now < 2000) {
    const AxiRequest request = sent < 4 ? read_request(0x10000 + 256ull * sent, 3) : idle();
    const AxiResponse response = bench.cycle(request);
    if (request.ar_valid && response.ar_ready) {
      if (issued < 0) issued = bench.now - 1;
      ++sent;
    }
    if (response.r_valid) {
      if (first_beat < 0) first_beat = bench.now - 1;
      data.push_back(response.r_data);
      expect(response.r_last == (data.size() % 4 == 0), "RLAST on beat " + std::to_string(data.size() - 1));
    }
  }
  expect(data.size() == 16, "16 read beats returned");
  for (size_t beat = 0; beat < data.size(); ++beat) {
    bool same = true;
    for (int byte = 0; byte < kBeatBytes; ++byte) same &= data[beat][byte] == pattern[beat * kBeatBytes + byte];
    expect(same, "read data of beat " + std::to_string(beat));
  }
  expect(first_beat - issued >= 12, "first beat after the latency");
  expect(bench.complaints.empty(), "no complaint on a legal master");
}

// Bursts in flight and their high-water mark
void high_water() {
  Harness bench(0, 300);
  bench.leave_reset();
  for (int burst = 0; burst < 40; ++burst) bench.cycle(read_request(0x20000 + 256ull * burst, 3));
  expect(bench.memory.reads_in_flight() == 40, "40 bursts in flight");
  while (bench.memory.reads_in_flight() > 0 && bench.now < 2000) bench.cycle(idle());
  expect(bench.memory.read_high_water() == 40, "high-water mark of 40");
  expect(bench.complaints.empty(), "no complaint while draining");
}

// Write strobes, W ahead of AW, and an error response that leaves memory alone
void writes() {
  Harness bench(20, 4);
  bench.recorder.error_address = 0x30040;
  bench.leave_reset();
  const uint64_t targets[] = {0x30000, 0x30040};
  for (uint64_t target : targets) {
    AxiRequest data = idle();
    data.w_valid = true;
    data.w_last = true;
    data.w_strb = 0x0F0F;
    for (int byte = 0; byte < kBeatBytes; ++byte) data.w_data[byte] = static_cast<uint8_t>(0xA0 + byte);
    while (!bench.cycle(data).w_ready) {
    }
    AxiRequest address = idle();
    address.aw_valid = true;
    address.aw_addr = target;
    address.aw_size = 6;
    address.aw_burst = 1;
    while (!bench.cycle(address).aw_ready) {
    }
  }
  while (bench.recorder.write_responses.size() < 2 && bench.now < 500) bench.cycle(idle());
  expect(bench.recorder.write_responses.size() == 2, "two B responses");
  expect(bench.recorder.write_responses.size() == 2 && bench.recorder.write_responses[1] == kDecErr,
         "error response on the chosen write");
  uint8_t seen[16];
  bench.memory.read(0x30000, seen, 16);
  expect(seen[0] == 0xA0 && seen[3] == 0xA3 && seen[4] == 0 && seen[8] == 0xA8 && seen[12] == 0, "strobed bytes only");
  bench.memory.read(0x30040, seen, 4);
  expect(seen[0] == 0, "failed write leaves memory unchanged");
  expect(bench.complaints.empty(), "no complaint on legal writes");
}

// The master-side checks fire
void violations() {
  Harness bench(100, 1);
  bench.leave_reset();
  bench.cycle(read_request(0x40000, 1));  // ARREADY is held low
  bench.cycle(idle());                    // ARVALID dropped before ARREADY
  AxiRequest lazy = idle();
  lazy.r_ready = false;
  bench.cycle(lazy);
  expect(bench.complained("ARVALID dropped"), "dropped ARVALID reported");
  expect(bench.complained("RREADY low"), "RREADY low reported");

  Harness early(0, 1);
  early.memory.set_reset(true);
  early.cycle(read_request(0x50000, 0));
  expect(early.complained("in reset"), "valid in reset reported");
  early.memory.set_reset(false);
  early.cycle(idle());
  expect(early.complained("first cycle after reset"), "ready in the first cycle after reset reported");

  Harness wide(0, 1);
  wide.leave_reset();
  wide.cycle(read_request(0x60000, 7));
  expect(wide.complained("512 bytes"), "burst over 256 bytes reported");
  wide.cycle(read_request(0x60FC0, 1));
  expect(wide.complained("crosses 4 KB"), "4 KB crossing reported");
}

// An injected read error is returned on its beat only
void read_error() {
  Harness bench(0, 2);
  bench.recorder.error_address = 0x70080;
  bench.leave_reset();
  bench.cycle(read_request(0x70000, 3));
  while (bench.recorder.beats.size() < 4 && bench.now < 100) bench.cycle(idle());
  expect(bench.recorder.responses.size() == 4, "four beats");
  for (size_t beat = 0; beat < bench.recorder.responses.size(); ++beat) {
    expect(bench.recorder.responses[beat] == (beat == 2 ? kSlvErr : kOkay), "response of beat " + std::to_string(beat));
  }
}

}  // namespace

int main() {
  reads_in_order();
  high_water();
  writes();
  violations();
  read_error();
  std::printf("axi_memory_test: %s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
