#pragma once

#include <deque>
#include <map>
#include <string>
#include <vector>

#include "bus.h"
#include "stimulus.h"

namespace top {

// Parses the LLR stream into records and compares them with the model in RE order
class Scoreboard {
 public:
  explicit Scoreboard(int show) : show_(show) {}

  void expect(const std::vector<ExpectedRecord>& records);
  void beat(const LlrBeat& beat, long cycle);
  void drop_pending();  // a reset ends every record in flight

  // Compares one whole record, for benches that see records rather than beats
  void compare(const ExpectedRecord& expected, const std::vector<int8_t>& seen);

  bool done() const { return pending_.empty() && beats_.empty(); }
  size_t pending() const { return pending_.size(); }

  long records() const { return records_; }
  long mismatches() const { return mismatches_; }
  long mismatched_records() const { return mismatched_records_; }
  long protocol_errors() const { return protocol_errors_; }
  long bits() const { return bits_; }
  long bit_errors() const { return bit_errors_; }
  long model_bit_errors() const { return model_bit_errors_; }
  long last_cycle() const { return last_cycle_; }

 private:
  void protocol(const std::string& text, long cycle);

  int show_;
  std::deque<ExpectedRecord> pending_;
  std::vector<LlrBeat> beats_;  // beats of the record being received
  long records_ = 0;
  long mismatches_ = 0;
  long mismatched_records_ = 0;
  long protocol_errors_ = 0;
  long shown_ = 0;
  long bits_ = 0;
  long bit_errors_ = 0;
  long model_bit_errors_ = 0;
  long last_cycle_ = 0;
};

// Parses m_axis_dl into REs and compares every sample with the model, in RE order
class DlScoreboard {
 public:
  explicit DlScoreboard(int show) : show_(show) {}

  void expect(const std::vector<ExpectedDl>& records);
  void beat(const DlBeat& beat, long cycle);
  void drop_pending();

  bool done() const { return pending_.empty() && beats_.empty(); }
  size_t pending() const { return pending_.size(); }

  long records() const { return records_; }
  long mismatches() const { return mismatches_; }
  long mismatched_records() const { return mismatched_records_; }
  long protocol_errors() const { return protocol_errors_; }
  long saturated() const { return saturated_; }
  long first_cycle() const { return first_cycle_; }
  long last_cycle() const { return last_cycle_; }

  // SQNR in dB against double precision, of the received samples and of the model
  double sqnr() const;
  double model_sqnr() const;

  // Received samples by group and RE, for the dump
  const std::map<std::pair<int, int>, pra::OutputRe>& received() const { return received_; }

 private:
  void protocol(const std::string& text, long cycle);
  void compare(const ExpectedDl& expected, const pra::OutputRe& seen);

  int show_;
  std::deque<ExpectedDl> pending_;
  std::vector<DlBeat> beats_;
  std::map<std::pair<int, int>, pra::OutputRe> received_;
  long records_ = 0;
  long mismatches_ = 0;
  long mismatched_records_ = 0;
  long protocol_errors_ = 0;
  long shown_ = 0;
  long saturated_ = 0;
  long first_cycle_ = -1;
  long last_cycle_ = 0;
  double signal_ = 0.0;
  double noise_ = 0.0;
  double model_noise_ = 0.0;
};

}  // namespace top
