#pragma once

#include <array>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "apb.h"
#include "axi_memory.h"
#include "bound.h"
#include "lookaside_dut.h"
#include "lookaside_options.h"
#include "scoreboard.h"
#include "stimulus.h"

namespace lookaside {

// One ring entry as firmware writes it, with what the bench has seen of it
struct Descriptor {
  int index = 0;
  int phase = 0;
  int plan = -1;  // stimulus plan, -1 for a refused descriptor
  int slot = 0;
  int seq = 0;
  int cause = 0;  // expected refusal cause
  std::string fault;
  top::JobWords words;
  uint64_t h_addr = 0;
  uint64_t y_addr = 0;
  uint64_t llr_addr = 0;
  uint64_t status_addr = 0;
  int h_words = 0;
  int y_words = 0;
  int records = 0;  // group size
  int bits = 0;     // LLRs per record

  BusError error = BusError::kNone;
  uint64_t error_address = 0;
  int max_delivered = 0;  // REs that can reach the core before a sample error
  int error_response = 0;
  int error_burst = -1;   // burst of the part that takes a drawn read error
  int error_beat = 0;     // 0 first beat, 1 last beat, 2 a random beat of that burst
  int bursts_seen = 0;    // bursts of the erroring part issued so far
  uint32_t old_status = 0;  // status buffer contents before the run
  bool status_misaligned = false;  // no write at all, retired behind the descriptors ahead
  Beat old_status_line{};          // line holding STATUS_ADDR before the run

  bool fetched = false;
  long fetch_cycle = -1;  // AR handshake of the descriptor read
  long fetch_rise = -1;   // cycle in which its ARVALID rose
  bool fetch_answered = false;
  bool dead = false;  // lost to a reset
  bool injected = false;
  bool skipped = false;  // descriptor read answered with an error
  long error_cycle = -1;  // cycle of the error response handshake
  bool status_error = false;  // the status write of the aborted job takes an error too
  bool status_injected = false;
  uint64_t next_read = 0;  // address the next data read must start at
  bool status_issued = false;
  int next_record = 0;
  int llr_outstanding = 0;
  int records_okay = 0;
  std::vector<int> record_writes;
  std::vector<int> h_reads;
  std::vector<int> y_reads;
  int status_writes = 0;
  bool status_done = false;
  bool passed = false;  // RING_HEAD read past it
  bool dropped = false;  // handed over or planned, and left unread by a restart
};

class Bench : public MemoryObserver {
 public:
  Bench(const Options& options, top::Stimulus& stimulus, VerilatedContext* context);
  int run();

  // MemoryObserver
  void read_burst(uint64_t address, int beats, long first_valid) override;
  int read_response(uint64_t address) override;
  void read_beat(uint64_t address, int response, bool last) override;
  void write_burst(uint64_t address, int beats, long first_valid) override;
  void write_beat(uint64_t address, const Beat& data, uint64_t strobe) override;
  int write_response(uint64_t address) override;
  void write_done(uint64_t address, int response) override;

 private:
  enum class Kind { kRing, kChannel, kSamples, kLlr, kStatus };
  struct Region {
    uint64_t end = 0;
    Kind kind = Kind::kRing;
    int descriptor = -1;
  };

  // LAYOUT
  void plan_descriptors();
  void add_region(uint64_t start, uint64_t bytes, Kind kind, int descriptor);
  const Region* find(uint64_t address, uint64_t* start) const;
  void fill_buffers(const Descriptor& descriptor);
  void write_descriptor(const Descriptor& descriptor);
  void draw_errors(const std::vector<int>& good);
  void place_read_error(Descriptor& descriptor, uint64_t address, int beats, bool part_end);

  // CYCLE
  void step();
  void firmware();
  void poll_head(uint32_t head);
  void run_until(const std::function<bool()>& stop);
  bool bus_busy(const AxiRequest& request) const;
  void observe_apb(const top::ApbRequest& request, const top::ApbResponse& response);

  // PHASES
  void draw_reset_point();
  bool reset_point_reached() const;
  void check_reset_point();
  void reset();
  int run_register_check();
  void enter_phase(int phase);
  void start_phase(int phase);
  uint32_t irq_enable() const;
  void expect_written(uint32_t address, const char* name, uint32_t value);
  void expect_register(uint32_t address, const std::string& name, uint32_t value, const std::string& when);
  bool phase_done() const;

  // REFUSED RING WRITES
  void ring_write(uint32_t address, uint32_t data, uint32_t strobe, bool refused, uint32_t after, const std::string& what);
  void expect_ring_refused(const std::string& what);
  void setup_refusals();
  void running_refusals(int first, int added);
  bool tail_back_refusals();
  void drained_resize();
  void check_registers();
  void check_buffers(const std::vector<int>& batch);

  // RETIREMENT WITHOUT A STATUS WRITE
  void retire_unwritten();

  // ERROR RESPONSES
  void error_response(Descriptor& descriptor);
  void check_reaction(const Descriptor& descriptor, long first_valid, bool write);
  void check_interrupt();

  // REQUESTS THAT MEET
  void time_collision(const AxiResponse& response);
  void update_bus_error_model();
  bool toggle_enable();
  void check_disabled();

  // RING TAKEDOWN
  int ring_of_phase(int phase) const;
  bool takedown();
  void disable_ring();
  void busy_restart();
  void poll_idle(std::function<void()> idle);
  void drained();
  void restart_ring();
  void resume_phase(int phase);

  // RESULTS
  void fail(const std::string& text);
  void report();

  Options options_;
  top::Stimulus& stimulus_;
  Dut dut_;
  AxiMemory memory_;
  top::ApbMaster apb_;
  top::Scoreboard scoreboard_;
  top::LatencyBound bound_;
  std::mt19937_64 rng_;

  std::vector<Descriptor> descriptors_;
  std::map<uint64_t, Region> regions_;
  uint64_t ring_base_ = 0;
  uint64_t moved_base_ = 0;  // ring base after a resizing restart
  int ring_ = 0;             // ring size of the current batch
  int first_counted_phase_ = 0;  // first batch since the last reset

  // Firmware
  int phase_ = 0;
  std::vector<int> phase_descriptors_;
  size_t next_ = 0;  // next descriptor of the phase to hand over
  int tail_ = 0;
  int head_ = 0;
  std::vector<int> slot_owner_;  // descriptor handed to the DMA, -1 when firmware owns the slot
  bool setup_done_ = false;
  bool starving_ = false;
  long refill_cycle_ = 0;
  long next_poll_ = 0;

  // Progress and figures
  long progress_cycle_ = 0;
  long watchdog_ = 0;
  long first_read_cycle_ = -1;
  long last_status_cycle_ = -1;
  bool stopped_ = false;
  bool drain_ = false;
  std::array<uint64_t, kEngines> engine_start_{};
  std::array<uint64_t, kEngines> engine_end_{};
  uint32_t rd_hwm_register_ = 0;
  int data_reads_ = 0;  // data bursts in flight, descriptor reads apart
  int data_read_high_water_ = 0;
  int descriptor_reads_ = 0;
  int last_data_descriptor_ = -1;
  // Reset point of the first batch
  int reset_target_ = -1;
  int reset_count_ = 0;  // words read, records issued or cycles waited before the reset

  // Reaction to error responses, in cycles after the handshake
  long read_reaction_ = -1;
  long write_reaction_ = -1;
  int reads_due_ = 0;   // read aborts before the last read of the job was issued
  int writes_due_ = 0;  // write aborts before the last LLR write was issued
  std::vector<long> error_cycles_;
  bool irq_last_ = false;
  int irq_rises_ = 0;
  int irq_timed_ = 0;
  int count_reads_ = 0;

  // STATUS.BUS_ERROR and CNT_BUS_ERROR as the interface note times them, and
  // the clears timed against error responses
  bool bus_error_bit_ = false;
  long bus_error_count_ = 0;
  long status_clear_cycle_ = -1;   // access cycle of the last clearing write
  long counter_clear_cycle_ = -1;
  long collide_setup_ = -1;        // setup cycle of the next timed clear
  long collide_error_ = -1;        // error response it is timed against
  int collide_offset_ = 0;         // cycles from that response to the access
  int collide_errors_ = 0;
  int collide_missed_ = 0;
  std::array<int, 3> collide_hits_{};  // timed clears by offset
  std::array<int, 3> collide_kept_{};  // of them, read back set or nonzero

  // RING_CTRL.ENABLE cleared in mid-traffic
  enum class Toggle { kRun, kShort, kDisabled };
  Toggle toggle_ = Toggle::kRun;
  int toggles_ = 0;
  int handed_ = 0;
  long disable_cycle_ = -1;       // access cycle of the clearing write, -1 before it completes
  int fetched_at_disable_ = 0;
  int reads_at_disable_ = 0;      // descriptor reads in flight then
  int fetched_after_disable_ = 0;
  int long_disables_ = 0;
  int doorbells_ = 0;
  bool idle_seen_ = false;

  // ENABLE and IDLE as the bench sees them. Every access that clears ENABLE
  // opens a window that the next access setting it closes, and at most
  // kLateReads descriptor reads may have their AR handshake inside it.
  bool enable_ = false;
  long window_open_ = -1;          // access cycle a of the clearing write
  long window_close_ = -1;         // access cycle of the write that set ENABLE again, -1 while disabled
  int window_reads_ = 0;
  int most_window_reads_ = 0;
  int windows_ = 0;
  int in_flight_descriptors_ = 0;  // fetched and not retired
  bool busy_ = false;              // work left at the start of the current cycle
  int busy_terms_ = 0;             // which of kBusyTerms hold
  long quiet_since_ = -1;
  long idle_read_cycle_ = -1;      // RING_STATUS read IDLE = 1 in this cycle, ENABLE 0 since
  long quiet_busy_cycle_ = -1;     // IDLE read 0 with nothing in flight that the bench can see
  int idle_reads_ = 0;

  // Ring takedown between the two batches
  enum class Takedown { kRun, kWaitError, kDisabled, kRestart, kDone };
  Takedown takedown_ = Takedown::kRun;
  int restarts_refused_busy_ = 0;
  int busy_attempts_ = 0;
  std::array<int, 5> refused_terms_{};  // refused restarts by the busy terms of their access cycle
  std::array<int, 5> idle_zero_terms_{};  // RING_STATUS reads of 0 likewise
  int bus_only_idle_zero_ = 0;
  int drained_head_ = -1;

  // Refused ring writes
  bool refusal_due_ = false;  // the running refusals wait for a batch of at least two
  int ring_refusals_ = 0;
  int ring_refusals_due_ = 0;
  int tail_back_first_ = -1;  // first slot of the batch that the pulled-back tail waits for

  std::vector<std::string> registers_;
  std::vector<std::string> failures_;
};

}  // namespace lookaside
