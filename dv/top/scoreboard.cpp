#include "scoreboard.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

namespace top {

void Scoreboard::expect(const std::vector<ExpectedRecord>& records) {
  pending_.insert(pending_.end(), records.begin(), records.end());
}

void Scoreboard::drop_pending() {
  pending_.clear();
  beats_.clear();
}

void Scoreboard::protocol(const std::string& text, long cycle) {
  ++protocol_errors_;
  if (protocol_errors_ <= show_) std::printf("PROTOCOL ERROR: cycle %ld: %s\n", cycle, text.c_str());
}

void Scoreboard::beat(const LlrBeat& beat, long cycle) {
  last_cycle_ = cycle;
  if (pending_.empty()) {
    protocol("LLR beat with no record expected", cycle);
    return;
  }
  const ExpectedRecord& expected = pending_.front();
  const int count = static_cast<int>(expected.llr.size());
  const int beats = (count + kLlrBytes - 1) / kLlrBytes;
  const int index = static_cast<int>(beats_.size());
  const bool final_beat = index == beats - 1;

  // TKEEP and TLAST
  const int held = final_beat ? count - kLlrBytes * index : kLlrBytes;
  const uint32_t keep = held == kLlrBytes ? 0xFFFFFFFFu : (1u << held) - 1;
  char text[160];
  if (beat.keep != keep) {
    std::snprintf(text, sizeof text, "group %d RE %d beat %d: TKEEP expected 0x%08x seen 0x%08x", expected.group,
                  expected.re, index, keep, beat.keep);
    protocol(text, cycle);
  }
  const bool last = final_beat && expected.last;
  if (beat.last != last) {
    std::snprintf(text, sizeof text, "group %d RE %d beat %d: TLAST expected %d seen %d", expected.group, expected.re,
                  index, last, beat.last);
    protocol(text, cycle);
  }
  beats_.push_back(beat);
  if (!final_beat) return;

  std::vector<int8_t> seen(count);
  for (int n = 0; n < count; ++n) seen[n] = static_cast<int8_t>(beats_[n / kLlrBytes].bytes[n % kLlrBytes]);
  compare(expected, seen);
  beats_.clear();
  pending_.pop_front();
}

void Scoreboard::compare(const ExpectedRecord& expected, const std::vector<int8_t>& seen) {
  ++records_;
  bool differs = false;
  for (size_t n = 0; n < seen.size(); ++n) {
    if (seen[n] != expected.llr[n]) {
      ++mismatches_;
      differs = true;
      if (shown_ < show_) {
        ++shown_;
        std::printf("MISMATCH: group %d RE %d bit %zu: expected %d seen %d\n", expected.group, expected.re, n,
                    expected.llr[n], seen[n]);
      }
    }

    // Hard decisions, a positive LLR means bit 0
    const uint8_t decided = seen[n] < 0 ? 1 : 0;
    ++bits_;
    bit_errors_ += decided != expected.sent[n];
    model_bit_errors_ += expected.model[n] != expected.sent[n];
  }
  mismatched_records_ += differs;
}

// DOWNLINK
void DlScoreboard::expect(const std::vector<ExpectedDl>& records) {
  pending_.insert(pending_.end(), records.begin(), records.end());
}

void DlScoreboard::drop_pending() {
  pending_.clear();
  beats_.clear();
}

void DlScoreboard::protocol(const std::string& text, long cycle) {
  ++protocol_errors_;
  if (protocol_errors_ <= show_) std::printf("PROTOCOL ERROR: cycle %ld: m_axis_dl %s\n", cycle, text.c_str());
}

void DlScoreboard::beat(const DlBeat& beat, long cycle) {
  if (first_cycle_ < 0) first_cycle_ = cycle;
  last_cycle_ = cycle;
  if (pending_.empty()) {
    protocol("beat with no RE expected", cycle);
    return;
  }
  const ExpectedDl& expected = pending_.front();
  const int beats = (expected.n_rx + kLanes - 1) / kLanes;
  const int index = static_cast<int>(beats_.size());
  const bool final_beat = index == beats - 1;
  char text[160];

  // Lanes at or above n_rx must be zero
  for (int lane = 0; lane < kLanes; ++lane) {
    if (index * kLanes + lane >= expected.n_rx && beat.lanes[lane] != 0) {
      std::snprintf(text, sizeof text, "group %d RE %d beat %d: lane %d above n_rx holds 0x%08x", expected.group,
                    expected.re, index, lane, beat.lanes[lane]);
      protocol(text, cycle);
      break;
    }
  }

  const bool last = final_beat && expected.last;
  if (beat.last != last) {
    std::snprintf(text, sizeof text, "group %d RE %d beat %d: TLAST expected %d seen %d", expected.group, expected.re,
                  index, last, beat.last);
    protocol(text, cycle);
  }
  beats_.push_back(beat);
  if (!final_beat) return;

  pra::OutputRe seen{};
  for (int antenna = 0; antenna < expected.n_rx; ++antenna) {
    const uint32_t lane = beats_[antenna / kLanes].lanes[antenna % kLanes];
    seen[antenna] = {static_cast<int16_t>(lane & 0xFFFF), static_cast<int16_t>(lane >> 16)};
  }
  compare(expected, seen);
  received_[{expected.group, expected.re}] = seen;
  beats_.clear();
  pending_.pop_front();
}

void DlScoreboard::compare(const ExpectedDl& expected, const pra::OutputRe& seen) {
  ++records_;
  bool differs = false;
  for (int antenna = 0; antenna < expected.n_rx; ++antenna) {
    const pra::Cplx16& want = expected.samples[antenna];
    const pra::Cplx16& got = seen[antenna];
    if (want.re != got.re || want.im != got.im) {
      ++mismatches_;
      differs = true;
      if (shown_ < show_) {
        ++shown_;
        std::printf("MISMATCH: m_axis_dl group %d RE %d antenna %d: expected (%d, %d) seen (%d, %d)\n",
                    expected.group, expected.re, antenna, want.re, want.im, got.re, got.im);
      }
    }
    const auto is_rail = [](int16_t value) { return value == 32767 || value == -32768; };
    saturated_ += is_rail(got.re) || is_rail(got.im);

    const pra::CplxD reference = expected.reference[antenna] * 32768.0;
    signal_ += std::norm(reference);
    noise_ += std::norm(pra::CplxD(got.re, got.im) - reference);
    model_noise_ += std::norm(pra::CplxD(want.re, want.im) - reference);
  }
  mismatched_records_ += differs;
}

double DlScoreboard::sqnr() const { return 10.0 * std::log10(signal_ / std::max(noise_, 1e-300)); }

double DlScoreboard::model_sqnr() const { return 10.0 * std::log10(signal_ / std::max(model_noise_, 1e-300)); }

}  // namespace top
