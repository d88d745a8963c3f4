#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <optional>
#include <string>

#include "bus.h"
#include "pra_types.h"

namespace top {

struct ApbOp {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint32_t strobe = 0xF;
  std::function<void(const ApbResponse&)> done;
};

// Staging register values of a job, also the first words of a lookaside descriptor
struct JobWords {
  uint32_t dim = 0;
  uint32_t search = 0;
  uint32_t qam = 0;
  uint32_t alpha = 0;
  uint32_t n0 = 0;
  uint32_t gain = 0;
};

JobWords job_words(const pra::Job& job);

// APB4 master, one transfer at a time, setup and access phases
class ApbMaster {
 public:
  void queue(ApbOp op) { ops_.push_back(std::move(op)); }

  // Goes ahead of the queue. Called between transfers and before drive(), it
  // puts the setup phase in the current cycle and the access in the next.
  void queue_front(ApbOp op) { ops_.push_front(std::move(op)); }
  void read(uint32_t address, std::function<void(const ApbResponse&)> done);
  void write(uint32_t address, uint32_t data, std::function<void(const ApbResponse&)> done = nullptr);

  ApbRequest drive();
  void edge(const ApbResponse& response);  // at the rising edge
  void clear();

  bool idle() const { return ops_.empty(); }
  bool in_access() const { return phase_ == Phase::kAccess; }
  bool between_transfers() const { return phase_ == Phase::kIdle; }
  long completed() const { return completed_; }
  long waits() const { return waits_; }

 private:
  enum class Phase { kIdle, kSetup, kAccess };
  Phase phase_ = Phase::kIdle;
  std::deque<ApbOp> ops_;
  long completed_ = 0;
  long waits_ = 0;
};

// Job programming as firmware does it: staging registers, then a read of JOB_PUSH
class Firmware {
 public:
  explicit Firmware(ApbMaster& apb) : apb_(apb) {}

  // Writes only the staging registers that differ from the last push
  void push(const pra::Job& job, int expected_seq, std::function<void()> accepted);

  // The staging writes of push() alone, for a push read timed by the caller
  void stage(const pra::Job& job);
  void forget_staging() { staged_.reset(); }

  long errors() const { return errors_; }
  const std::string& first_error() const { return first_error_; }

 private:
  void fail(const std::string& text);

  ApbMaster& apb_;
  std::optional<JobWords> staged_;
  long errors_ = 0;
  std::string first_error_;
};

}  // namespace top
