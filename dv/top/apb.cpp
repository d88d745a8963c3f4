#include "apb.h"

#include <cstdio>

#include "pra_regs.h"

namespace top {

void ApbMaster::read(uint32_t address, std::function<void(const ApbResponse&)> done) {
  ApbOp op;
  op.address = address;
  op.done = std::move(done);
  queue(std::move(op));
}

void ApbMaster::write(uint32_t address, uint32_t data, std::function<void(const ApbResponse&)> done) {
  ApbOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.done = std::move(done);
  queue(std::move(op));
}

ApbRequest ApbMaster::drive() {
  if (phase_ == Phase::kIdle && !ops_.empty()) phase_ = Phase::kSetup;
  ApbRequest request;
  if (phase_ == Phase::kIdle) return request;
  const ApbOp& op = ops_.front();
  request.select = true;
  request.enable = phase_ == Phase::kAccess;
  request.write = op.write;
  request.address = op.address;
  request.data = op.write ? op.data : 0;
  request.strobe = op.write ? op.strobe : 0;
  return request;
}

void ApbMaster::edge(const ApbResponse& response) {
  if (phase_ == Phase::kSetup) {
    phase_ = Phase::kAccess;
    return;
  }
  if (phase_ != Phase::kAccess) return;
  if (!response.ready) {
    ++waits_;
    return;
  }
  ApbOp op = std::move(ops_.front());
  ops_.pop_front();
  phase_ = Phase::kIdle;
  ++completed_;
  if (op.done) op.done(response);
}

void ApbMaster::clear() {
  ops_.clear();
  phase_ = Phase::kIdle;
}

void Firmware::fail(const std::string& text) {
  if (errors_++ == 0) first_error_ = text;
  std::printf("APB ERROR: %s\n", text.c_str());
}

JobWords job_words(const pra::Job& job) {
  JobWords words;
  words.dim = (static_cast<uint32_t>(job.n_rx) << PRA_JOB_DIM_N_RX_SHIFT) |
              (static_cast<uint32_t>(job.n_layers) << PRA_JOB_DIM_N_LAYERS_SHIFT) |
              (static_cast<uint32_t>(job.group_size) << PRA_JOB_DIM_GROUP_SIZE_SHIFT) |
              (static_cast<uint32_t>(job.downlink) << PRA_JOB_DIM_DOWNLINK_SHIFT);
  words.search = (static_cast<uint32_t>(job.k) << PRA_JOB_SEARCH_K_SHIFT) |
                 (static_cast<uint32_t>(job.segments) << PRA_JOB_SEARCH_SEGMENTS_SHIFT) |
                 (static_cast<uint32_t>(job.fill) << PRA_JOB_SEARCH_FILL_SHIFT) |
                 (static_cast<uint32_t>(job.mmse) << PRA_JOB_SEARCH_MMSE_SHIFT);
  for (int layer = 0; layer < pra::kMaxLayers; ++layer) {
    words.qam |= static_cast<uint32_t>(job.qam[layer]) << PRA_JOB_QAM_SHIFT(layer);
  }
  words.alpha = job.alpha;
  words.n0 = job.n0;
  words.gain = job.gain;
  return words;
}

void Firmware::stage(const pra::Job& job) {
  const JobWords next = job_words(job);

  // STAGING
  auto write = [&](uint32_t address, uint32_t value, uint32_t old, bool known) {
    if (known && value == old) return;
    apb_.write(address, value, [this, address](const ApbResponse& response) {
      if (response.error) fail("PSLVERR on a staging write to offset " + std::to_string(address));
    });
  };
  const bool known = staged_.has_value();
  const JobWords old = known ? *staged_ : JobWords{};
  write(PRA_REG_JOB_DIM, next.dim, old.dim, known);
  write(PRA_REG_JOB_SEARCH, next.search, old.search, known);
  write(PRA_REG_JOB_QAM, next.qam, old.qam, known);
  write(PRA_REG_JOB_ALPHA, next.alpha, old.alpha, known);
  write(PRA_REG_JOB_N0, next.n0, old.n0, known);
  write(PRA_REG_JOB_GAIN, next.gain, old.gain, known);
  staged_ = next;
}

void Firmware::push(const pra::Job& job, int expected_seq, std::function<void()> accepted) {
  stage(job);

  // PUSH
  apb_.read(PRA_REG_JOB_PUSH, [this, expected_seq, accepted](const ApbResponse& response) {
    const uint32_t seq = (response.data >> PRA_JOB_PUSH_SEQ_SHIFT) & PRA_JOB_PUSH_SEQ_MASK;
    const bool ok = (response.data >> PRA_JOB_PUSH_ACCEPTED_SHIFT) & PRA_JOB_PUSH_ACCEPTED_MASK;
    const uint32_t cause = (response.data >> PRA_JOB_PUSH_CAUSE_SHIFT) & PRA_JOB_PUSH_CAUSE_MASK;
    if (response.error || !ok) {
      char text[128];
      std::snprintf(text, sizeof text, "push refused: cause %u, PSLVERR %d", cause, response.error);
      fail(text);
    } else if (static_cast<int>(seq) != expected_seq) {
      fail("push returned sequence number " + std::to_string(seq) + ", expected " + std::to_string(expected_seq));
    }
    if (accepted) accepted();
  });
}

}  // namespace top
