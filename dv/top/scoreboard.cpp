#include "scoreboard.h"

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

}  // namespace top
