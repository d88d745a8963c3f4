#include "lookaside_bench.h"

#include <algorithm>
#include <cstdio>

#include "pra_qam.h"
#include "pra_regs.h"
#include "register_check.h"

namespace lookaside {

namespace {

constexpr int kResetCycles = 4;
constexpr int kDrainCycles = 300;
constexpr int kPollGap = 8;
constexpr int kLateReads = 2;  // descriptor reads that may follow the write clearing ENABLE
constexpr long kQuietSlack = 2;

// The terms of RING_STATUS.IDLE as the bench sees them
constexpr const char* kBusyTerms[] = {"a descriptor in flight", "ARVALID", "a read outstanding", "AWVALID or WVALID",
                                      "a write outstanding"};

// Reaction to an error response, counted from the cycle of its handshake
constexpr long kAbortCycles = 1;  // last cycle in which a request of the job may rise
constexpr long kIrqCycles = 2;    // irq_o rises in this cycle
constexpr uint32_t kBuildValue = 0x01408440u;
constexpr uint64_t kRingBase = 0x80000000ull;
constexpr uint64_t kMovedRingBase = 0x80040000ull;
constexpr uint64_t kBufferBase = 0x100000000ull;
constexpr uint64_t kBufferStride = 0x10000;
constexpr int kWordsPerBeat = 2;  // 512-bit words per 1024-bit stream beat

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

// Errors that abort the job and set BUS_ERROR in its status word
bool aborts(const Descriptor& descriptor) {
  return descriptor.injected && (descriptor.error == BusError::kColumns || descriptor.error == BusError::kSamples ||
                                 descriptor.error == BusError::kWrite);
}

uint32_t status_word(int cause, bool bus_error, int records, int seq) {
  return (static_cast<uint32_t>(cause) << PRA_DSTAT_CAUSE_SHIFT) | (bus_error ? PRA_DSTAT_BUS_ERROR : 0u) |
         (static_cast<uint32_t>(records) << PRA_DSTAT_RECORDS_SHIFT) |
         (static_cast<uint32_t>(seq) << PRA_DSTAT_SEQ_SHIFT) | PRA_DSTAT_DONE;
}

}  // namespace

Bench::Bench(const Options& options, top::Stimulus& stimulus, VerilatedContext* context)
    : options_(options),
      stimulus_(stimulus),
      dut_(context, options.stimulus.seed),
      memory_({options.stimulus.backpressure, options.mem_latency, 256, 0}, options.stimulus.seed, *this,
              [this](const std::string& text) { fail("AXI: " + text); }),
      scoreboard_(options.stimulus.show),
      bound_(stimulus.plans()),
      rng_(options.stimulus.seed * 0xd1b54a32d192ed03ull + 5) {
  watchdog_ = options.stimulus.watchdog;
  if (!options.stimulus.watchdog_given) {
    watchdog_ = std::max(watchdog_, top::engine_quiet_cycles(stimulus.plans()) + options.mem_latency);
  }
  ring_ = options.ring;
  plan_descriptors();
  if (options.stimulus.reset_mid) draw_reset_point();
}

void Bench::fail(const std::string& text) {
  if (failures_.size() < 20) std::printf("FAIL: cycle %ld: %s\n", dut_.cycle(), text.c_str());
  failures_.push_back(text);
}

// LAYOUT
// Good descriptors follow the stimulus plans of each phase. Refused ones are
// placed after the first, third and fifth good one of the last phase, and
// the bus error goes to the good descriptor in the middle of that phase
// unless --bus-errors draws the errors. A restart after a bus error takes
// the error in the first phase instead.
int Bench::ring_of_phase(int phase) const {
  return phase > 0 && options_.restart == Restart::kResize ? options_.restart_ring : options_.ring;
}

void Bench::plan_descriptors() {
  const top::Options& stimulus = options_.stimulus;
  const int blocks = (stimulus.rx + top::kLanes - 1) / top::kLanes;
  const int phases = stimulus.reset_mid || stimulus.two_batches ? 2 : 1;
  const int error_phase = options_.restart == Restart::kBusError ? 0 : phases - 1;
  int field_cases = 0;
  int align_cases = 0;
  int status_cases = 0;
  int status_field_cases = 0;

  // K of 0, group size of 0, a reserved QAM code, then K and group size together
  auto break_field = [](Descriptor& descriptor, int variant) {
    const uint32_t k_mask = PRA_JOB_SEARCH_K_MASK << PRA_JOB_SEARCH_K_SHIFT;
    const uint32_t group_mask = PRA_JOB_DIM_GROUP_SIZE_MASK << PRA_JOB_DIM_GROUP_SIZE_SHIFT;
    if (variant == 0 || variant == 3) descriptor.words.search &= ~k_mask;
    if (variant == 1 || variant == 3) descriptor.words.dim &= ~group_mask;
    if (variant == 2) descriptor.words.qam |= 5u << PRA_JOB_QAM_SHIFT(0);
    const char* names[] = {"K of 0", "group size of 0", "reserved QAM code 5", "K and group size of 0"};
    const int causes[] = {PRA_CAUSE_K, PRA_CAUSE_GROUP_SIZE, PRA_CAUSE_QAM, PRA_CAUSE_K};
    descriptor.fault = names[variant];
    descriptor.cause = causes[variant];
  };

  // Offset 4 puts the word above lanes 0 to 3, and 60 puts it in the last lane
  auto misalign_status = [](Descriptor& descriptor, int variant) {
    const int offsets[] = {4, 32, 1, 60};
    descriptor.status_addr += offsets[variant];
    descriptor.status_misaligned = true;
    descriptor.fault += std::string(descriptor.fault.empty() ? "" : " and ") + "STATUS_ADDR + " +
                        std::to_string(offsets[variant]);
  };

  for (int phase = 0; phase < phases; ++phase) {
    std::vector<int> plans;
    for (const top::GroupPlan& plan : stimulus_.plans()) {
      if (plan.phase == phase) plans.push_back(plan.index);
    }
    const bool last = phase == phases - 1;
    std::vector<int> order;  // plan index, or -1 - k for bad descriptor k
    for (size_t position = 0; position < plans.size(); ++position) {
      order.push_back(plans[position]);
      const size_t bad = position / 2;
      if (last && position % 2 == 0 && bad < options_.bad.size()) order.push_back(-1 - static_cast<int>(bad));
    }
    const bool fixed_error = phase == error_phase && options_.bus_errors == 0 && options_.bus_error != BusError::kNone;
    const int error_plan = fixed_error ? plans[plans.size() / 2] : -1;

    int slot = 0;
    for (int entry : order) {
      Descriptor descriptor;
      descriptor.index = static_cast<int>(descriptors_.size());
      descriptor.phase = phase;
      descriptor.slot = slot;
      descriptor.seq = slot % 16;
      slot = (slot + 1) % ring_of_phase(phase);

      // A refused descriptor copies the fields of a good one and breaks one rule
      const top::GroupPlan& model = stimulus_.plans()[entry >= 0 ? entry : plans.front()];
      descriptor.plan = entry >= 0 ? entry : -1;
      descriptor.words = top::job_words(model.job);
      descriptor.h_words = model.job.n_layers * blocks * kWordsPerBeat;
      descriptor.y_words = model.job.group_size * blocks * kWordsPerBeat;
      descriptor.records = model.job.group_size;
      for (int layer = 0; layer < model.job.n_layers; ++layer) descriptor.bits += pra::qam_bits(model.job.qam[layer]);

      // Buffers in a 64 KB window of their own, each at a random 64-byte
      // offset or just below a 4 KB boundary
      const uint64_t window = kBufferBase + kBufferStride * descriptor.index;
      auto offset = [&](int lines) { return 64ull * (rng_() % lines); };
      if (options_.near_4k) {
        descriptor.h_addr = window + 0x1000 - 64ull * (1 + rng_() % 3);
        descriptor.y_addr = window + 0x3000 - 64ull * (1 + rng_() % 3);
      } else {
        descriptor.h_addr = window + offset(64);
        descriptor.y_addr = window + 0x2000 + offset(64);
      }
      descriptor.llr_addr = window + 0x8000 + offset(32);
      descriptor.status_addr = window + 0xC000 + offset(8);

      if (entry < 0) {
        const BadDescriptor bad = options_.bad[-1 - entry];
        switch (bad) {
          case BadDescriptor::kField:
            break_field(descriptor, field_cases++ % 4);
            break;
          case BadDescriptor::kAlign: {
            const int variant = align_cases++ % 3;
            const char* names[] = {"H_ADDR + 32", "Y_ADDR + 16", "LLR_ADDR + 8"};
            uint64_t* addresses[] = {&descriptor.h_addr, &descriptor.y_addr, &descriptor.llr_addr};
            *addresses[variant] += 32 >> variant;
            descriptor.fault = names[variant];
            descriptor.cause = PRA_CAUSE_ALIGN;
            break;
          }
          case BadDescriptor::kDownlink:
            descriptor.words.dim |= 1u << PRA_JOB_DIM_DOWNLINK_SHIFT;
            descriptor.fault = "downlink";
            descriptor.cause = PRA_CAUSE_DOWNLINK;
            break;
          case BadDescriptor::kStatusAlign:
            misalign_status(descriptor, status_cases++ % 4);
            descriptor.cause = PRA_CAUSE_ALIGN;
            break;
          case BadDescriptor::kStatusField:
            break_field(descriptor, status_field_cases % 4);
            misalign_status(descriptor, status_field_cases++ % 4);
            break;
        }
      }

      if (entry >= 0 && entry == error_plan) {
        descriptor.error = options_.bus_error;
        descriptor.error_response = options_.error_response != 0 ? options_.error_response
                                    : options_.stimulus.seed % 2        ? kSlvErr
                                                                         : kDecErr;
        switch (options_.bus_error) {
          case BusError::kColumns:
            descriptor.error_address = descriptor.h_addr + 64ull * (rng_() % descriptor.h_words);
            break;
          case BusError::kSamples: {
            const int word = static_cast<int>(rng_() % descriptor.y_words);
            descriptor.error_address = descriptor.y_addr + 64ull * word;
            descriptor.max_delivered = word / (blocks * kWordsPerBeat);
            break;
          }
          case BusError::kWrite:
            descriptor.error_address = descriptor.llr_addr + 64ull * (rng_() % descriptor.records);
            break;
          case BusError::kDescriptor:
          case BusError::kStatus:
          case BusError::kNone:
            break;
        }
      }

      descriptor.record_writes.assign(descriptor.records, 0);
      descriptor.h_reads.assign(descriptor.h_words, 0);
      descriptor.y_reads.assign(descriptor.y_words, 0);
      const uint64_t align = ~63ull;
      add_region(descriptor.h_addr & align, 64ull * descriptor.h_words + 64, Kind::kChannel, descriptor.index);
      add_region(descriptor.y_addr & align, 64ull * descriptor.y_words + 64, Kind::kSamples, descriptor.index);
      add_region(descriptor.llr_addr & align, 64ull * descriptor.records + 64, Kind::kLlr, descriptor.index);
      add_region(descriptor.status_addr & align, 64, Kind::kStatus, descriptor.index);
      descriptors_.push_back(descriptor);
      fill_buffers(descriptors_.back());
      descriptors_.back().old_status = memory_.read32(descriptor.status_addr);
      memory_.read(descriptor.status_addr & align, descriptors_.back().old_status_line.data(), kBeatBytes);
    }
  }

  if (options_.bus_errors > 0) {
    std::vector<int> good;
    for (const Descriptor& descriptor : descriptors_) {
      if (descriptor.phase == phases - 1 && descriptor.plan >= 0) good.push_back(descriptor.index);
    }
    draw_errors(good);
  }
  for (Descriptor& descriptor : descriptors_) {
    const bool aborting = descriptor.error == BusError::kColumns || descriptor.error == BusError::kSamples ||
                          descriptor.error == BusError::kWrite;
    descriptor.status_error = options_.status_error_after_abort && aborting;
  }

  ring_base_ = kRingBase + 64ull * (rng_() % 64);
  add_region(ring_base_, 64ull * options_.ring, Kind::kRing, -1);
  if (options_.restart == Restart::kResize) {
    moved_base_ = kMovedRingBase + 64ull * (rng_() % 64);
    add_region(moved_base_, 64ull * options_.restart_ring, Kind::kRing, -1);
  }
}

// Each error takes its own good descriptor of the last batch. A read error
// falls on the first, the last or a random beat of a drawn burst of its part,
// which is fixed when that burst is issued, and a write error on the first,
// the last or a random record. The draws use their own generator, so the
// rest of the stimulus does not change with them.
void Bench::draw_errors(const std::vector<int>& good) {
  std::mt19937_64 draw(options_.stimulus.seed * 0x9e3779b97f4a7c15ull + 17);
  std::vector<int> order = good;
  std::shuffle(order.begin(), order.end(), draw);
  const BusError kinds[] = {BusError::kColumns, BusError::kSamples, BusError::kWrite, BusError::kDescriptor,
                            BusError::kStatus};
  const int count = std::min<int>(options_.bus_errors, static_cast<int>(order.size()));

  for (int error = 0; error < count; ++error) {
    Descriptor& descriptor = descriptors_[order[error]];
    descriptor.error = options_.bus_error_given ? options_.bus_error : kinds[draw() % 5];
    descriptor.error_response = draw() % 2 ? kSlvErr : kDecErr;
    descriptor.error_beat = static_cast<int>(draw() % 3);
    switch (descriptor.error) {
      case BusError::kColumns:
        descriptor.error_burst = static_cast<int>(draw() % ((descriptor.h_words + 3) / 4));
        break;
      case BusError::kSamples:
        descriptor.error_burst = static_cast<int>(draw() % ((descriptor.y_words + 3) / 4));
        break;
      case BusError::kWrite: {
        const int last = descriptor.records - 1;
        const int records[] = {0, last, static_cast<int>(draw() % descriptor.records)};
        descriptor.error_address = descriptor.llr_addr + 64ull * records[descriptor.error_beat];
        break;
      }
      case BusError::kDescriptor:
      case BusError::kStatus:
      case BusError::kNone:
        break;
    }
    if (descriptor.error_beat == 2) descriptor.error_beat = 2 + static_cast<int>(draw() % 4);
  }
}

void Bench::place_read_error(Descriptor& descriptor, uint64_t address, int beats, bool part_end) {
  if (descriptor.error_burst < 0 || descriptor.error_address != 0) return;
  if (descriptor.bursts_seen++ != descriptor.error_burst && !part_end) return;
  int beat = (descriptor.error_beat - 2) % beats;
  if (descriptor.error_beat == 0) beat = 0;
  if (descriptor.error_beat == 1) beat = beats - 1;
  descriptor.error_address = address + 64ull * beat;
  if (descriptor.error == BusError::kSamples) {
    const int blocks = (options_.stimulus.rx + top::kLanes - 1) / top::kLanes;
    const int word = static_cast<int>((descriptor.error_address - descriptor.y_addr) / 64);
    descriptor.max_delivered = word / (blocks * kWordsPerBeat);
  }
}

void Bench::add_region(uint64_t start, uint64_t bytes, Kind kind, int descriptor) {
  regions_[start] = {start + bytes, kind, descriptor};
}

const Bench::Region* Bench::find(uint64_t address, uint64_t* start) const {
  auto region = regions_.upper_bound(address);
  if (region == regions_.begin()) return nullptr;
  --region;
  if (address >= region->second.end) return nullptr;
  if (start != nullptr) *start = region->first;
  return &region->second;
}

// Channel and sample beats as on the receive stream, lanes 0 to 15 at the
// lower address of each 128-byte beat. Refused descriptors get random data.
void Bench::fill_buffers(const Descriptor& descriptor) {
  std::vector<uint8_t> bytes;
  if (descriptor.plan >= 0) {
    for (const top::RxBeat& beat : stimulus_.plans()[descriptor.plan].beats) {
      for (uint32_t lane : beat.lanes) {
        for (int byte = 0; byte < 4; ++byte) bytes.push_back(static_cast<uint8_t>(lane >> (8 * byte)));
      }
    }
  } else {
    bytes.resize(64ull * (descriptor.h_words + descriptor.y_words));
    for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(rng_());
  }
  const size_t channel = 64ull * descriptor.h_words;
  memory_.write(descriptor.h_addr, bytes.data(), channel);
  memory_.write(descriptor.y_addr, bytes.data() + channel, bytes.size() - channel);

  // Old contents in the LLR and status buffers
  std::vector<uint8_t> junk(64ull * descriptor.records);
  for (uint8_t& byte : junk) byte = static_cast<uint8_t>(rng_());
  memory_.write(descriptor.llr_addr, junk.data(), junk.size());
  memory_.write(descriptor.status_addr, junk.data(), 4);
  if (descriptor.status_misaligned) {
    Beat line;
    for (uint8_t& byte : line) byte = static_cast<uint8_t>(rng_());
    memory_.write(descriptor.status_addr & ~63ull, line.data(), line.size());
  }
}

void Bench::write_descriptor(const Descriptor& descriptor) {
  uint8_t bytes[PRA_DESC_BYTES] = {};
  auto put = [&](int offset, uint64_t value, int count) {
    for (int byte = 0; byte < count; ++byte) bytes[offset + byte] = static_cast<uint8_t>(value >> (8 * byte));
  };
  put(PRA_DESC_JOB_DIM, descriptor.words.dim, 4);
  put(PRA_DESC_JOB_SEARCH, descriptor.words.search, 4);
  put(PRA_DESC_JOB_QAM, descriptor.words.qam, 4);
  put(PRA_DESC_JOB_ALPHA, descriptor.words.alpha, 4);
  put(PRA_DESC_JOB_N0, descriptor.words.n0, 4);
  put(PRA_DESC_JOB_GAIN, descriptor.words.gain, 4);
  put(24, rng_(), 8);  // reserved, must be ignored
  put(PRA_DESC_H_ADDR, descriptor.h_addr, 8);
  put(PRA_DESC_Y_ADDR, descriptor.y_addr, 8);
  put(PRA_DESC_LLR_ADDR, descriptor.llr_addr, 8);
  put(PRA_DESC_STATUS_ADDR, descriptor.status_addr, 8);
  memory_.write(ring_base_ + 64ull * descriptor.slot, bytes, sizeof bytes);
}

// MEMORY OBSERVER
void Bench::read_burst(uint64_t address, int beats, long first_valid) {
  progress_cycle_ = dut_.cycle();
  if (first_read_cycle_ < 0) first_read_cycle_ = dut_.cycle();
  uint64_t start = 0;
  const Region* first = find(address, &start);

  // DESCRIPTOR READS
  if (first != nullptr && first->kind == Kind::kRing) {
    ++descriptor_reads_;
    if (beats != 1) fail("descriptor read of " + std::to_string(beats) + " beats at " + hex(address));
    const int slot = static_cast<int>((address - start) / 64);
    const long handshake = dut_.cycle() - 1;
    if ((address - start) % 64 != 0) fail("descriptor read at " + hex(address) + ", off the 64-byte slots");
    if (start != ring_base_ || slot >= ring_) {
      fail("descriptor read at " + hex(address) + ", outside the ring at " + hex(ring_base_) + " of " +
           std::to_string(ring_) + " slots");
      return;
    }
    if (window_open_ >= 0 && handshake > window_open_ && (window_close_ < 0 || handshake <= window_close_)) {
      ++window_reads_;
      most_window_reads_ = std::max(most_window_reads_, window_reads_);
      if (window_reads_ > kLateReads) {
        fail("descriptor read of slot " + std::to_string(slot) + " taken on AR in cycle " + std::to_string(handshake) +
             ", the " + std::to_string(window_reads_) + "th after the write that cleared ENABLE in cycle " +
             std::to_string(window_open_) + ", at most " + std::to_string(kLateReads) + " allowed");
      }
    }
    if (idle_read_cycle_ >= 0) {
      fail("descriptor read in cycle " + std::to_string(handshake) + " after RING_STATUS.IDLE read 1 in cycle " +
           std::to_string(idle_read_cycle_) + " with ENABLE clear");
    }
    quiet_busy_cycle_ = -1;
    if (slot_owner_[slot] < 0) {
      fail("descriptor read of ring slot " + std::to_string(slot) + ", which firmware has not handed over");
      return;
    }
    Descriptor& fetched = descriptors_[slot_owner_[slot]];
    if (fetched.fetched) fail("descriptor " + std::to_string(fetched.index) + " read twice");
    fetched.fetched = true;
    ++in_flight_descriptors_;
    fetched.fetch_cycle = handshake;
    fetched.fetch_rise = first_valid;
    if (fetched.plan >= 0) bound_.start_group(fetched.seq, fetched.plan);
    int held = 0;
    for (int index : phase_descriptors_) held += descriptors_[index].fetched && !descriptors_[index].status_done;
    if (held > 8) fail(std::to_string(held) + " descriptors held between their read and their status write");
    return;
  }

  // DATA READS
  ++data_reads_;
  data_read_high_water_ = std::max(data_read_high_water_, data_reads_);
  if (data_reads_ > 32) fail(std::to_string(data_reads_) + " data read bursts in flight");
  for (int beat = 0; beat < beats; ++beat) {
    const uint64_t word = address + 64ull * beat;
    const Region* region = find(word, &start);
    if (region == nullptr || region->kind == Kind::kRing) {
      fail("read outside every buffer at " + hex(word));
      return;
    }
    Descriptor& descriptor = descriptors_[region->descriptor];
    const std::string name = "descriptor " + std::to_string(descriptor.index);
    if (region->kind != Kind::kChannel && region->kind != Kind::kSamples) {
      fail("read of the LLR or status buffer of " + name);
    } else if (descriptor.dead) {
      fail("read for " + name + " after the reset");
    } else if (descriptor.plan < 0) {
      fail("data read for refused " + name + " (" + descriptor.fault + ")");
    } else if (descriptor.skipped) {
      fail("data read for " + name + ", whose descriptor read failed");
    } else if (!descriptor.fetched) {
      fail("data read for " + name + " before its descriptor was read");
    } else if (beat == 0) {
      check_reaction(descriptor, first_valid, false);
    }
    if (beat > 0 || descriptor.plan < 0 || descriptor.dead || region->kind == Kind::kLlr ||
        region->kind == Kind::kStatus) {
      continue;
    }

    const bool channel = region->kind == Kind::kChannel;
    if ((channel && descriptor.error == BusError::kColumns) || (!channel && descriptor.error == BusError::kSamples)) {
      const uint64_t part_end = channel ? descriptor.h_addr + 64ull * descriptor.h_words
                                        : descriptor.y_addr + 64ull * descriptor.y_words;
      place_read_error(descriptor, word, beats, word + 64ull * beats >= part_end);
    }

    // Channel part, then sample part, each in address order, job after job
    if (descriptor.index < last_data_descriptor_) fail("data read for " + name + " after reads of a later job");
    last_data_descriptor_ = std::max(last_data_descriptor_, descriptor.index);
    if (descriptor.next_read == 0) descriptor.next_read = descriptor.h_addr;
    if (word == descriptor.y_addr && descriptor.next_read == descriptor.h_addr + 64ull * descriptor.h_words) {
      descriptor.next_read = descriptor.y_addr;
    }
    if (word != descriptor.next_read) {
      fail("read at " + hex(word) + " for " + name + ", where " + hex(descriptor.next_read) + " was due");
    }
    descriptor.next_read = word + 64ull * beats;
  }
}

int Bench::read_response(uint64_t address) {
  uint64_t start = 0;
  const Region* region = find(address, &start);
  if (region != nullptr && region->kind == Kind::kRing) {
    const int owner = slot_owner_[(address - start) / 64];
    if (owner < 0) return kOkay;
    Descriptor& descriptor = descriptors_[owner];
    if (descriptor.error != BusError::kDescriptor || descriptor.injected) return kOkay;
    descriptor.injected = true;
    descriptor.error_address = address;
    return descriptor.error_response;
  }
  if (region == nullptr || region->descriptor < 0) return kOkay;
  Descriptor& descriptor = descriptors_[region->descriptor];
  if (descriptor.injected || descriptor.error_address != address) return kOkay;
  if (descriptor.error != BusError::kColumns && descriptor.error != BusError::kSamples) return kOkay;
  descriptor.injected = true;
  return descriptor.error_response;
}

void Bench::read_beat(uint64_t address, int response, bool last) {
  progress_cycle_ = dut_.cycle();
  uint64_t start = 0;
  const Region* region = find(address, &start);
  if (last && region != nullptr && region->kind == Kind::kRing) --descriptor_reads_;
  if (last && (region == nullptr || region->kind != Kind::kRing)) --data_reads_;

  // A failed descriptor read skips the descriptor, which then has no status write
  if (region != nullptr && region->kind == Kind::kRing) {
    const int owner = slot_owner_[(address - start) / 64];
    if (owner < 0) return;
    Descriptor& descriptor = descriptors_[owner];
    descriptor.fetch_answered = true;
    if (response == kOkay) {
      if (descriptor.status_misaligned) descriptor.status_issued = true;
      retire_unwritten();
      return;
    }
    descriptor.skipped = true;
    descriptor.status_issued = true;
    descriptor.status_done = true;
    --in_flight_descriptors_;
    error_response(descriptor);
    retire_unwritten();
    return;
  }
  if (region == nullptr || region->descriptor < 0) return;
  Descriptor& descriptor = descriptors_[region->descriptor];
  const int word = static_cast<int>((address - start) / 64);
  if (region->kind == Kind::kChannel && word < descriptor.h_words) ++descriptor.h_reads[word];
  if (region->kind == Kind::kSamples && word < descriptor.y_words) ++descriptor.y_reads[word];
  if (response != kOkay && descriptor.error_cycle < 0) {
    error_response(descriptor);
    reads_due_ += descriptor.next_read != descriptor.y_addr + 64ull * descriptor.y_words;
  }
}

void Bench::write_burst(uint64_t address, int beats, long first_valid) {
  progress_cycle_ = dut_.cycle();
  uint64_t start = 0;
  const Region* region = find(address, &start);
  if (region == nullptr || region->kind == Kind::kRing || region->kind == Kind::kChannel ||
      region->kind == Kind::kSamples) {
    fail("write outside the LLR and status buffers at " + hex(address));
    return;
  }
  Descriptor& descriptor = descriptors_[region->descriptor];
  const std::string name = "descriptor " + std::to_string(descriptor.index);
  if (beats != 1) fail("write burst of " + std::to_string(beats) + " beats for " + name);
  if (descriptor.dead) fail("write for " + name + " after the reset");

  if (region->kind == Kind::kLlr) {
    const int record = static_cast<int>((address - descriptor.llr_addr) / 64);
    if (descriptor.plan < 0) fail("LLR write for refused " + name);
    if (descriptor.skipped) fail("LLR write for " + name + ", whose descriptor read failed");
    if (record != descriptor.next_record) {
      fail("LLR record " + std::to_string(record) + " of " + name + " written where record " +
           std::to_string(descriptor.next_record) + " was due");
    }
    check_reaction(descriptor, first_valid, true);
    descriptor.next_record = record + 1;
    ++descriptor.llr_outstanding;
    return;
  }

  // Status word, in ring order
  if (descriptor.status_misaligned) {
    fail("write at " + hex(address) + " into the line of the misaligned STATUS_ADDR " + hex(descriptor.status_addr) +
         " of " + name + " (" + descriptor.fault + ")");
    return;
  }
  if (address != descriptor.status_addr) fail("status write at " + hex(address) + " for " + name);
  if (descriptor.skipped) fail("status written for " + name + ", whose descriptor read failed");
  for (int index : phase_descriptors_) {
    if (index >= descriptor.index) break;
    if (!descriptors_[index].status_issued) fail("status of " + name + " written before that of descriptor " + std::to_string(index));
  }
  descriptor.status_issued = true;
  if (descriptor.llr_outstanding > 0) {
    fail("status of " + name + " written with " + std::to_string(descriptor.llr_outstanding) +
         " LLR writes still without a response");
  }
  if (descriptor.plan >= 0 && descriptor.error_cycle < 0 && descriptor.next_record != descriptor.records) {
    fail("status of " + name + " written after " + std::to_string(descriptor.next_record) + " of " +
         std::to_string(descriptor.records) + " records");
  }
}

void Bench::write_beat(uint64_t address, const Beat& data, uint64_t strobe) {
  progress_cycle_ = dut_.cycle();
  uint64_t start = 0;
  const Region* region = find(address, &start);
  if (region == nullptr || region->descriptor < 0) return;
  Descriptor& descriptor = descriptors_[region->descriptor];
  const std::string name = "descriptor " + std::to_string(descriptor.index);

  if (region->kind == Kind::kLlr) {
    const int record = static_cast<int>((address - descriptor.llr_addr) / 64);
    if (descriptor.plan < 0 || record < 0 || record >= descriptor.records) {
      fail("LLR write outside the records of " + name + " at " + hex(address));
      return;
    }
    const uint64_t mask = descriptor.bits >= 64 ? ~0ull : (1ull << descriptor.bits) - 1;
    if (strobe != mask) fail("WSTRB " + hex(strobe) + " on record " + std::to_string(record) + " of " + name);
    if (descriptor.record_writes[record]++ > 0) fail("record " + std::to_string(record) + " of " + name + " written twice");
    if (descriptor.error == BusError::kColumns && descriptor.injected) fail("LLR record written for " + name + ", whose channel read failed");
    if (descriptor.error == BusError::kSamples && descriptor.injected && record >= descriptor.max_delivered) {
      fail("LLR record " + std::to_string(record) + " written for " + name + ", whose samples never arrived whole");
    }

    const top::GroupPlan& plan = stimulus_.plans()[descriptor.plan];
    top::ExpectedRecord expected;
    expected.group = descriptor.index;
    expected.re = record;
    expected.llr = plan.detected[record].llr.record.llr;
    expected.sent = plan.sent[record];
    expected.model = plan.detected[record].llr.hard_bits;
    std::vector<int8_t> seen(expected.llr.size());
    for (size_t bit = 0; bit < seen.size(); ++bit) seen[bit] = static_cast<int8_t>(data[bit]);
    scoreboard_.compare(expected, seen);
    return;
  }

  if (region->kind != Kind::kStatus) return;
  if (descriptor.status_misaligned) {
    ++descriptor.status_writes;
    return;
  }
  if (strobe != 0xF) fail("status WSTRB " + hex(strobe) + " for " + name);
  const uint32_t value = data[0] | (data[1] << 8) | (data[2] << 16) | (static_cast<uint32_t>(data[3]) << 24);
  const bool bus_error = aborts(descriptor);
  const int records = descriptor.plan >= 0 ? descriptor.records_okay : 0;
  const uint32_t expected = status_word(descriptor.cause, bus_error, records, descriptor.seq);
  if (value != expected) {
    fail("status of " + name + " is " + hex(value) + ", expected " + hex(expected) + " (cause " +
         std::to_string(descriptor.cause) + ", bus error " + std::to_string(bus_error) + ", " +
         std::to_string(records) + " records, seq " + std::to_string(descriptor.seq) + ")");
  }
  if (++descriptor.status_writes > 1) fail("status of " + name + " written twice");
}

int Bench::write_response(uint64_t address) {
  uint64_t start = 0;
  const Region* region = find(address, &start);
  if (region == nullptr || region->descriptor < 0) return kOkay;
  Descriptor& descriptor = descriptors_[region->descriptor];
  if (region->kind == Kind::kStatus && descriptor.status_error && aborts(descriptor) && !descriptor.status_injected) {
    descriptor.status_injected = true;
    return descriptor.error_response;
  }
  if (descriptor.injected) return kOkay;
  if (region->kind == Kind::kStatus && descriptor.error == BusError::kStatus && address == descriptor.status_addr) {
    descriptor.injected = true;
    descriptor.error_address = address;
    return descriptor.error_response;
  }
  if (region->kind != Kind::kLlr || descriptor.error != BusError::kWrite || descriptor.error_address != address) {
    return kOkay;
  }
  descriptor.injected = true;
  return descriptor.error_response;
}

void Bench::write_done(uint64_t address, int response) {
  progress_cycle_ = dut_.cycle();
  uint64_t start = 0;
  const Region* region = find(address, &start);
  if (region == nullptr || region->descriptor < 0) return;
  Descriptor& descriptor = descriptors_[region->descriptor];
  if (region->kind == Kind::kLlr) {
    --descriptor.llr_outstanding;
    if (response == kOkay) ++descriptor.records_okay;
    if (response != kOkay && descriptor.error_cycle < 0) {
      error_response(descriptor);
      writes_due_ += descriptor.next_record < descriptor.records;
    }
  } else if (region->kind == Kind::kStatus) {
    if (response != kOkay) error_response(descriptor);
    if (!descriptor.status_done) --in_flight_descriptors_;
    descriptor.status_done = true;
    last_status_cycle_ = dut_.cycle();
    retire_unwritten();
  }
}

// RETIREMENT WITHOUT A STATUS WRITE
// A descriptor with a misaligned STATUS_ADDR retires once it has been read
// and every descriptor ahead of it has retired. As for a skipped one, the
// bench may retire it a few cycles before the DMA does.
void Bench::retire_unwritten() {
  for (int index : phase_descriptors_) {
    Descriptor& descriptor = descriptors_[index];
    if (descriptor.status_done) continue;
    if (!descriptor.status_misaligned || !descriptor.fetch_answered || descriptor.dead) return;
    descriptor.status_done = true;
    --in_flight_descriptors_;
  }
}

// ERROR RESPONSES
// Called from the memory edge, so the handshake was in the cycle before the
// current count.
void Bench::error_response(Descriptor& descriptor) {
  descriptor.error_cycle = dut_.cycle() - 1;
  error_cycles_.push_back(descriptor.error_cycle);
}

// A request that rose after the error response of its job must rise within
// kAbortCycles of it. Requests raised before the response may still go out.
void Bench::check_reaction(const Descriptor& descriptor, long first_valid, bool write) {
  if (descriptor.error_cycle < 0 || first_valid <= descriptor.error_cycle) return;
  const long delay = first_valid - descriptor.error_cycle;
  long& reaction = write ? write_reaction_ : read_reaction_;
  reaction = std::max(reaction, delay);
  if (delay > kAbortCycles) {
    fail(std::string(write ? "LLR write" : "read") + " for descriptor " + std::to_string(descriptor.index) +
         " raised " + std::to_string(delay) + " cycles after its error response in cycle " +
         std::to_string(descriptor.error_cycle) + ", at most " + std::to_string(kAbortCycles) + " allowed");
  }
}

// With IRQ_ENABLE holding BUS_ERROR only, irq_o must be high exactly
// kIrqCycles after every error response and rise only then. Firmware clears
// the bit after each rise, so every error that finds it clear is timed.
void Bench::check_interrupt() {
  if (!options_.irq_bus_error) return;
  const long cycle = dut_.cycle();
  const bool irq = dut_.irq();
  if (options_.collide != Collide::kNone && irq != bus_error_bit_) {
    fail(std::string("irq_o ") + (irq ? "high" : "low") + " with STATUS.BUS_ERROR " +
         (bus_error_bit_ ? "set" : "clear") + " by the error responses and clearing writes so far");
  }
  for (long error : error_cycles_) {
    if (error + kIrqCycles != cycle) continue;
    ++irq_timed_;
    if (!irq) {
      fail("irq_o low " + std::to_string(kIrqCycles) + " cycles after the error response in cycle " +
           std::to_string(error));
    }
  }
  if (irq && !irq_last_) {
    ++irq_rises_;
    long last = -1;
    bool timed = false;
    for (long error : error_cycles_) {
      if (error < cycle) last = std::max(last, error);
      timed = timed || error + kIrqCycles == cycle;
    }
    if (!timed) {
      const std::string since = last < 0 ? "without an error response"
                                         : std::to_string(cycle - last) + " cycles after the last error response";
      fail("irq_o rose " + since + ", expected " + std::to_string(kIrqCycles));
    }
    apb_.write(PRA_REG_STATUS, PRA_ST_BUS_ERROR,
               [this](const top::ApbResponse&) { status_clear_cycle_ = dut_.cycle() - 1; });

    // The callback runs at the edge that ends the access cycle. Timed
    // clears of the counter leave it at the model's value.
    apb_.read(PRA_REG_CNT_BUS_ERROR, [this](const top::ApbResponse& read) {
      const long access = dut_.cycle() - 1;
      long counted = 0;
      for (long error : error_cycles_) counted += error + kIrqCycles <= access;
      if (options_.collide == Collide::kCounter) counted = bus_error_count_;
      ++count_reads_;
      if (read.data != counted) {
        fail("CNT_BUS_ERROR read " + std::to_string(read.data) + " in cycle " + std::to_string(access) + ", expected " +
             std::to_string(counted));
      }
    });
  }
  irq_last_ = irq;
}

// REQUESTS THAT MEET
// A clear of STATUS.BUS_ERROR or CNT_BUS_ERROR whose access phase falls one
// cycle after an error response, in the cycle whose closing edge sets the
// bit and counts, or two cycles after it, once the edge has passed. The two
// offsets take turns over the error responses, and each clear is followed by
// a read of what it cleared.
void Bench::time_collision(const AxiResponse& response) {
  const long cycle = dut_.cycle();
  const bool error = (response.r_valid && response.r_resp != kOkay) || (response.b_valid && response.b_resp != kOkay);
  if (error) {
    collide_offset_ = 1 + collide_errors_ % 2;
    collide_error_ = cycle;
    collide_setup_ = cycle + collide_offset_ - 1;
    ++collide_errors_;
  }
  if (collide_setup_ != cycle) return;
  collide_setup_ = -1;
  if (!apb_.between_transfers()) {
    ++collide_missed_;
    return;
  }

  const bool status = options_.collide == Collide::kStatus;
  const int offset = collide_offset_;
  const long access = cycle + 1;
  const long error_cycle = collide_error_;
  top::ApbOp clear;
  clear.write = true;
  clear.address = status ? PRA_REG_STATUS : PRA_REG_CNT_BUS_ERROR;
  clear.data = status ? PRA_ST_BUS_ERROR : static_cast<uint32_t>(rng_());
  clear.done = [this, status, access, offset, error_cycle](const top::ApbResponse& write) {
    const long done = dut_.cycle() - 1;
    if (write.error) fail("PSLVERR on the clear timed against an error response");
    if (done != access) {
      fail("clear timed for cycle " + std::to_string(access) + " took its access in cycle " + std::to_string(done));
    }
    if (status) {
      status_clear_cycle_ = done;
    } else {
      counter_clear_cycle_ = done;
    }
    ++collide_hits_[offset];
    std::printf("clear of %s in cycle %ld, %d after the error response in cycle %ld\n",
                status ? "STATUS.BUS_ERROR" : "CNT_BUS_ERROR", done, offset, error_cycle);
  };
  top::ApbOp check;
  check.address = clear.address;
  check.done = [this, status, offset](const top::ApbResponse& read) {
    const long access = dut_.cycle() - 1;
    if (status) {
      const bool set = read.data & PRA_ST_BUS_ERROR;
      collide_kept_[offset] += set;
      if (set != bus_error_bit_) {
        fail(std::string("STATUS.BUS_ERROR read ") + (set ? "set" : "clear") + " in cycle " + std::to_string(access) +
             " after a clear " + std::to_string(offset) + " cycles after an error response, expected " +
             (bus_error_bit_ ? "set" : "clear"));
      }
    } else {
      collide_kept_[offset] += read.data != 0;
      if (read.data != bus_error_count_) {
        fail("CNT_BUS_ERROR read " + std::to_string(read.data) + " in cycle " + std::to_string(access) +
             " after a clear " + std::to_string(offset) + " cycles after an error response, expected " +
             std::to_string(bus_error_count_));
      }
    }
  };
  apb_.queue_front(std::move(check));
  apb_.queue_front(std::move(clear));
}

// The edge that ends cycle t + 1 sets the bit and counts each error response
// of cycle t. The set wins over a clear in the same cycle, and the counter
// keeps that cycle's increment.
void Bench::update_bus_error_model() {
  const long ended = dut_.cycle() - 1;
  long increments = 0;
  for (long error : error_cycles_) increments += error + 1 == ended;
  bus_error_bit_ = (bus_error_bit_ && status_clear_cycle_ != ended) || increments > 0;
  bus_error_count_ = (counter_clear_cycle_ == ended ? 0 : bus_error_count_) + increments;
}

// Firmware clears RING_CTRL.ENABLE while descriptors it has handed over are
// still unread. Every other time it sets the bit again at once. Otherwise it
// clears it with a descriptor read in flight, polls RING_STATUS until IDLE
// is 1, checks that the rest stayed unread, and then sets it.
bool Bench::toggle_enable() {
  if (options_.disable_mid == 0 || toggles_ >= options_.disable_mid) return false;
  int finished = 0;
  int fetched = 0;
  for (int index : phase_descriptors_) {
    finished += descriptors_[index].status_done;
    fetched += descriptors_[index].fetched;
  }

  switch (toggle_) {
    case Toggle::kRun: {
      if (finished < 1 + 3 * toggles_ || handed_ - fetched < 2) return false;

      // A clear that waits for idle comes while a descriptor read is in flight
      const bool wait = toggles_ % 2 == 0;
      if (wait && descriptor_reads_ == 0) return false;
      disable_cycle_ = -1;
      idle_seen_ = false;
      apb_.write(PRA_REG_RING_CTRL, 0, [this](const top::ApbResponse& write) {
        if (write.error) fail("PSLVERR on the RING_CTRL write");
        disable_cycle_ = dut_.cycle() - 1;
        fetched_at_disable_ = 0;
        for (int index : phase_descriptors_) fetched_at_disable_ += descriptors_[index].fetched;
        reads_at_disable_ = descriptor_reads_;
        std::printf("RING_CTRL.ENABLE cleared in cycle %ld: %d of %d descriptors handed over were read, %d reads in "
                    "flight\n",
                    disable_cycle_, fetched_at_disable_, handed_, reads_at_disable_);
      });
      toggle_ = wait ? Toggle::kDisabled : Toggle::kShort;
      return true;
    }
    case Toggle::kShort:
      apb_.write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE);
      toggle_ = Toggle::kRun;
      ++toggles_;
      return true;
    case Toggle::kDisabled: {
      if (!idle_seen_) {
        if (dut_.cycle() < next_poll_) return false;
        poll_idle([this]() { idle_seen_ = true; });
        return true;
      }
      check_disabled();
      apb_.write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE);
      toggle_ = Toggle::kRun;
      ++toggles_;
      ++long_disables_;
      return true;
    }
  }
  return false;
}

// With the ring disabled and idle, every descriptor read has finished and
// RING_HEAD has passed exactly those, and some handed over stayed unread
void Bench::check_disabled() {
  int fetched = 0;
  for (int index : phase_descriptors_) {
    const Descriptor& descriptor = descriptors_[index];
    if (!descriptor.fetched) continue;
    ++fetched;
    if (!descriptor.status_done) fail("descriptor " + std::to_string(index) + " still in flight when IDLE read 1");
    if (descriptor.fetch_cycle > disable_cycle_) {
      ++fetched_after_disable_;
      std::printf("descriptor %d read after the clearing write: ARVALID rose %+ld cycles from it, taken %+ld\n",
                  index, descriptor.fetch_rise - disable_cycle_, descriptor.fetch_cycle - disable_cycle_);
    }
  }
  std::printf("ring idle with ENABLE clear in cycle %ld: %d of %d descriptors handed over were read, %d after the "
              "write\n",
              dut_.cycle(), fetched, handed_, fetched - fetched_at_disable_);
  if (fetched >= handed_) {
    fail("every descriptor handed over was read after RING_CTRL.ENABLE was cleared in cycle " +
         std::to_string(disable_cycle_));
  }
  const int expected = fetched % ring_;
  apb_.read(PRA_REG_RING_HEAD, [this, expected](const top::ApbResponse& read) {
    if (read.data != static_cast<uint32_t>(expected)) {
      fail("RING_HEAD read " + std::to_string(read.data) + " with the ring disabled and idle, expected " +
           std::to_string(expected) + ", the slot after the last descriptor read");
    }
    poll_head(read.data);
  });
}

// RING TAKEDOWN
// In the first batch firmware clears ENABLE in mid-traffic, with descriptors
// handed over and unread and a descriptor read in flight, or once a bus
// error has aborted a job. It polls RING_STATUS until IDLE is 1, checks what
// ran, writes RESTART and checks the ring at index 0. The second batch then
// starts from slot 0. With --reset-at drain the reset falls in the drain.
bool Bench::takedown() {
  const bool active = options_.restart != Restart::kNone || options_.reset_at == ResetPoint::kDrain;
  if (!active || phase_ != 0) return false;
  const long cycle = dut_.cycle();

  switch (takedown_) {
    case Takedown::kRun: {
      if (options_.restart == Restart::kBusError) {
        bool errored = false;
        for (int index : phase_descriptors_) errored = errored || descriptors_[index].error_cycle >= 0;
        if (!errored) return false;
        takedown_ = Takedown::kWaitError;
        return true;
      }
      int finished = 0;
      int fetched = 0;
      for (int index : phase_descriptors_) {
        finished += descriptors_[index].status_done;
        fetched += descriptors_[index].fetched;
      }
      if (finished < 2 || handed_ - fetched < 2 || descriptor_reads_ == 0) return false;

      // RESTART while enabled, alone and with ENABLE, leaves the ring running
      if (options_.restart == Restart::kBusy) {
        const uint32_t tail = static_cast<uint32_t>(tail_);
        ring_write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE | PRA_RING_CTRL_RESTART, 0xF, true, PRA_RING_CTRL_ENABLE,
                   "RESTART with ENABLE while enabled");
        ring_write(PRA_REG_RING_CTRL, PRA_RING_CTRL_RESTART, 0xF, true, PRA_RING_CTRL_ENABLE,
                   "RESTART clearing ENABLE while enabled");
        expect_register(PRA_REG_RING_TAIL, "RING_TAIL", tail, "after RESTART while enabled");
        expect_ring_refused("RESTART while enabled");
      }
      disable_ring();
      return true;
    }

    // STATUS.BUS_ERROR is set at the edge that ends the cycle after the
    // error response
    case Takedown::kWaitError:
      if (cycle < next_poll_) return true;
      next_poll_ = cycle + kPollGap;
      apb_.read(PRA_REG_STATUS, [this](const top::ApbResponse& read) {
        if (takedown_ == Takedown::kWaitError && (read.data & PRA_ST_BUS_ERROR)) disable_ring();
      });
      return true;

    case Takedown::kDisabled:
      if (disable_cycle_ < 0) return true;
      if (cycle < next_poll_) {
        if (options_.restart == Restart::kBusy) busy_restart();
        return true;
      }
      poll_idle([this]() {
        if (takedown_ != Takedown::kDisabled) return;
        if (options_.reset_at == ResetPoint::kDrain) {
          takedown_ = Takedown::kDone;
          return;
        }
        takedown_ = Takedown::kRestart;
        drained();
      });
      return true;

    case Takedown::kRestart:
    case Takedown::kDone:
      return true;
  }
  return true;
}

// The clearing write opens the window of late descriptor reads. A restart
// that sets ENABLE is refused whatever IDLE reads, and one with PSTRB[0]
// clear is taken as a write that keeps ENABLE.
void Bench::disable_ring() {
  takedown_ = Takedown::kDisabled;
  disable_cycle_ = -1;
  apb_.write(PRA_REG_RING_CTRL, 0, [this](const top::ApbResponse& write) {
    if (write.error) fail("PSLVERR on the RING_CTRL write that clears ENABLE");
    disable_cycle_ = dut_.cycle() - 1;
    int fetched = 0;
    for (int index : phase_descriptors_) fetched += descriptors_[index].fetched;
    std::printf("RING_CTRL.ENABLE cleared in cycle %ld: %d of %d descriptors handed over were read, %d in flight, "
                "%d descriptor reads outstanding\n",
                disable_cycle_, fetched, handed_, in_flight_descriptors_, descriptor_reads_);
  });
  if (options_.restart != Restart::kBusy) return;

  const uint32_t tail = static_cast<uint32_t>(tail_);
  ring_write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE | PRA_RING_CTRL_RESTART, 0xF, true, 0,
             "RESTART with ENABLE while disabled");
  ring_write(PRA_REG_RING_CTRL, PRA_RING_CTRL_RESTART, 0x2, false, 0, "RESTART with PSTRB[0] clear");
  expect_register(PRA_REG_RING_TAIL, "RING_TAIL", tail, "after RESTART while draining");
}

// RESTART through the drain, each refused and changing nothing. An attempt
// goes out only while a descriptor read has not yet issued its status write,
// because that descriptor cannot retire before the access phase, so the DMA
// is surely busy then.
void Bench::busy_restart() {
  bool unwritten = false;
  for (int index : phase_descriptors_) {
    const Descriptor& descriptor = descriptors_[index];
    unwritten = unwritten || (descriptor.fetched && !descriptor.status_issued);
  }
  if (!unwritten) return;
  top::ApbOp restart;
  restart.write = true;
  restart.address = PRA_REG_RING_CTRL;
  restart.data = PRA_RING_CTRL_RESTART;
  restart.done = [this](const top::ApbResponse& write) {
    if (!write.error) return;  // observe_apb reports an accepted restart
    ++restarts_refused_busy_;
    for (size_t term = 0; term < refused_terms_.size(); ++term) refused_terms_[term] += busy_terms_ >> term & 1;
  };
  apb_.queue(std::move(restart));
  if (++busy_attempts_ % 16 == 0) {
    expect_register(PRA_REG_RING_TAIL, "RING_TAIL", static_cast<uint32_t>(tail_), "after RESTART while draining");
    apb_.read(PRA_REG_STATUS, [this](const top::ApbResponse& read) {
      if (!(read.data & PRA_ST_RING_REFUSED)) fail("STATUS.RING_REFUSED clear after RESTART while draining");
    });
  }
}

void Bench::poll_idle(std::function<void()> idle) {
  next_poll_ = dut_.cycle() + kPollGap;
  apb_.read(PRA_REG_RING_STATUS, [this, idle](const top::ApbResponse& read) {
    next_poll_ = dut_.cycle() + kPollGap;
    if (read.data & PRA_RING_STATUS_IDLE) idle();
  });
}

// IDLE read 1 after the clearing write: every descriptor read has retired,
// RING_HEAD is the slot after the last one read, and the rest stay unread.
// The ring is not empty, so a new size is refused until the restart.
void Bench::drained() {
  int fetched = 0;
  for (int index : phase_descriptors_) {
    const Descriptor& descriptor = descriptors_[index];
    if (!descriptor.fetched) continue;
    ++fetched;
    if (!descriptor.status_done) fail("descriptor " + std::to_string(index) + " still in flight when IDLE read 1");
  }
  drained_head_ = fetched % ring_;
  std::printf("ring idle in cycle %ld, %ld cycles after ENABLE was cleared: %d of %d descriptors handed over were "
              "read, %d of them after the write\n",
              dut_.cycle(), dut_.cycle() - disable_cycle_, fetched, handed_, window_reads_);
  apb_.read(PRA_REG_RING_HEAD, [this](const top::ApbResponse& read) {
    if (read.data != static_cast<uint32_t>(drained_head_)) {
      fail("RING_HEAD read " + std::to_string(read.data) + " on the drained ring, expected " +
           std::to_string(drained_head_) + ", the slot after the last descriptor read");
    }
    poll_head(read.data);
  });
  expect_register(PRA_REG_RING_TAIL, "RING_TAIL", static_cast<uint32_t>(tail_), "on the drained ring");
  if (options_.restart == Restart::kResize && drained_head_ != tail_) {
    ring_write(PRA_REG_RING_SIZE, static_cast<uint32_t>(options_.restart_ring), 0xF, true,
               static_cast<uint32_t>(ring_), "RING_SIZE on a drained ring with descriptors unread");
    expect_ring_refused("a size written before the restart");
  }
  restart_ring();
}

// RESTART returns the tail, the head and the fetch index to 0 and keeps the
// base, the size, STATUS and the counters. A second one changes nothing.
void Bench::restart_ring() {
  const uint32_t base_low = static_cast<uint32_t>(ring_base_);
  const uint32_t base_high = static_cast<uint32_t>(ring_base_ >> 32);
  top::ApbOp restart;
  restart.write = true;
  restart.address = PRA_REG_RING_CTRL;
  restart.data = PRA_RING_CTRL_RESTART;
  restart.done = [this](const top::ApbResponse& write) {
    if (write.error) fail("RESTART refused on the drained ring");
    int dropped = 0;
    for (int index : phase_descriptors_) {
      Descriptor& descriptor = descriptors_[index];
      descriptor.dropped = !descriptor.fetched;
      dropped += descriptor.dropped && slot_owner_[descriptor.slot] == index;
    }
    std::printf("RESTART taken in cycle %ld, %d descriptors handed over and dropped unread\n", dut_.cycle() - 1,
                dropped);
  };
  apb_.queue(std::move(restart));

  // RING_HEAD is cleared one cycle after RING_TAIL, still in time for the
  // first access after the restart
  int done = 0;
  for (int index : phase_descriptors_) done += descriptors_[index].status_writes;
  const uint32_t size = static_cast<uint32_t>(ring_);
  const bool refused_left = options_.restart == Restart::kBusy;
  auto expect = [this](uint32_t address, const std::string& name, uint32_t value) {
    expect_register(address, name, value, "after RESTART");
  };
  expect(PRA_REG_RING_HEAD, "RING_HEAD", 0);
  expect(PRA_REG_RING_TAIL, "RING_TAIL", 0);
  expect(PRA_REG_RING_CTRL, "RING_CTRL", 0);
  expect(PRA_REG_RING_STATUS, "RING_STATUS", PRA_RING_STATUS_IDLE);
  expect(PRA_REG_RING_SIZE, "RING_SIZE", size);
  expect(PRA_REG_RING_BASE_LO, "RING_BASE_LO", base_low);
  expect(PRA_REG_RING_BASE_HI, "RING_BASE_HI", base_high);
  expect(PRA_REG_DMA_RD_OUT, "DMA_RD_OUT", 0);
  expect(PRA_REG_DMA_WR_OUT, "DMA_WR_OUT", 0);
  expect(PRA_REG_CNT_DESC_DONE, "CNT_DESC_DONE", static_cast<uint32_t>(done));
  apb_.read(PRA_REG_DMA_RD_HWM, [this](const top::ApbResponse& read) {
    const uint32_t high_water = static_cast<uint32_t>(memory_.read_high_water());
    if (read.data != high_water) {
      fail("DMA_RD_HWM read " + std::to_string(read.data) + " after RESTART, expected " + std::to_string(high_water));
    }
  });
  apb_.read(PRA_REG_STATUS, [this, refused_left](const top::ApbResponse& read) {
    if (((read.data & PRA_ST_RING_REFUSED) != 0) != refused_left) {
      fail("STATUS read " + hex(read.data) + " after RESTART, RING_REFUSED expected " +
           (refused_left ? "set" : "clear"));
    }
    if (!(read.data & PRA_ST_DESC_DONE)) fail("STATUS.DESC_DONE clear after RESTART");
  });
  if (refused_left) expect_ring_refused("RESTART while draining");

  // A tail handed over with ENABLE clear and taken back by a restart, then a
  // restart at index 0, each followed at once by a read
  const uint32_t last = static_cast<uint32_t>(ring_ - 1);
  ring_write(PRA_REG_RING_TAIL, last, 0xF, false, last, "RING_TAIL after RESTART");
  auto restart_then = [this](uint32_t address, const std::string& name, uint32_t value) {
    apb_.write(PRA_REG_RING_CTRL, PRA_RING_CTRL_RESTART, [this](const top::ApbResponse& write) {
      if (write.error) fail("RESTART refused on the idle ring");
    });
    expect_register(address, name, value, "in the access after RESTART");
  };
  restart_then(PRA_REG_RING_TAIL, "RING_TAIL", 0);
  restart_then(PRA_REG_RING_STATUS, "RING_STATUS", PRA_RING_STATUS_IDLE);
  restart_then(PRA_REG_RING_HEAD, "RING_HEAD", 0);
  ring_write(PRA_REG_RING_TAIL, 0, 0xF, false, 0, "RING_TAIL of 0 after RESTART");

  if (options_.restart == Restart::kResize) {
    const uint32_t moved_low = static_cast<uint32_t>(moved_base_);
    const uint32_t moved_high = static_cast<uint32_t>(moved_base_ >> 32);
    const uint32_t new_size = static_cast<uint32_t>(options_.restart_ring);
    ring_write(PRA_REG_RING_BASE_LO, moved_low, 0xF, false, moved_low, "RING_BASE_LO after RESTART");
    ring_write(PRA_REG_RING_BASE_HI, moved_high, 0xF, false, moved_high, "RING_BASE_HI after RESTART");
    ring_write(PRA_REG_RING_SIZE, new_size, 0xF, false, new_size, "RING_SIZE after RESTART");
  }
  apb_.read(PRA_REG_ID, [this](const top::ApbResponse&) { takedown_ = Takedown::kDone; });
}

// The second batch runs on the restarted ring without a reset, from slot 0
// and sequence number 0
void Bench::resume_phase(int phase) {
  enter_phase(phase);
  if (options_.restart == Restart::kResize) ring_base_ = moved_base_;
  progress_cycle_ = dut_.cycle();
  apb_.write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE, [this](const top::ApbResponse& write) {
    if (write.error) fail("PSLVERR on the RING_CTRL write that enables the restarted ring");
  });
}

// CYCLE
void Bench::step() {
  firmware();

  // INPUTS
  // The memory goes first, so that a clear can be timed against the error
  // response it shows in this cycle.
  const AxiResponse response = memory_.drive(dut_.cycle());
  if (options_.collide != Collide::kNone) time_collision(response);
  const top::ApbRequest apb_request = apb_.drive();
  dut_.set_apb(apb_request);
  dut_.set_axi(response);
  dut_.settle();
  bound_.observe(dut_.engine_ports(), dut_.cycle());

  // OUTPUTS
  const top::ApbResponse apb = dut_.apb();
  const AxiRequest request = dut_.axi();
  check_interrupt();
  busy_terms_ = (in_flight_descriptors_ > 0 ? 1 : 0) | (request.ar_valid ? 2 : 0) |
                (memory_.reads_in_flight() > 0 ? 4 : 0) | (request.aw_valid || request.w_valid ? 8 : 0) |
                (memory_.writes_in_flight() > 0 ? 16 : 0);
  busy_ = busy_terms_ != 0;
  if (busy_) {
    quiet_since_ = -1;
  } else if (quiet_since_ < 0) {
    quiet_since_ = dut_.cycle();
  }
  if (idle_read_cycle_ >= 0 && (request.ar_valid || request.aw_valid || request.w_valid)) {
    fail(std::string(request.ar_valid ? "ARVALID" : request.aw_valid ? "AWVALID" : "WVALID") + " high in cycle " +
         std::to_string(dut_.cycle()) + " after RING_STATUS.IDLE read 1 in cycle " + std::to_string(idle_read_cycle_) +
         " with ENABLE clear");
    idle_read_cycle_ = -1;
  }
  observe_apb(apb_request, apb);
  if (drain_ && (request.ar_valid || request.aw_valid || request.w_valid)) {
    fail("AXI request after the ring went idle");
    drain_ = false;
  }

  // EDGE
  const long apb_before = apb_.completed();
  dut_.tick();
  apb_.edge(apb);
  memory_.edge(request, response, dut_.cycle() - 1);
  update_bus_error_model();
  if (apb_.completed() != apb_before && !setup_done_) progress_cycle_ = dut_.cycle();
  engine_end_ = dut_.engine_counts();

  if (dut_.context()->gotError()) {
    fail("assertion or $error in the RTL");
    dut_.context()->gotError(false);
    stopped_ = true;
  }
}

// Firmware hands descriptors over in batches, polls the head and refills
// slots as they come back. With --starve it lets the ring run empty and
// idle before each refill.
void Bench::firmware() {
  if (!setup_done_ || !apb_.idle()) return;
  if (toggle_enable() || tail_back_refusals() || takedown()) return;
  const long cycle = dut_.cycle();
  const int outstanding = (tail_ - head_ + ring_) % ring_;

  if (starving_) {
    if (outstanding > 0 || cycle < next_poll_) {
      if (cycle >= next_poll_) apb_.read(PRA_REG_RING_HEAD, [this](const top::ApbResponse& read) { poll_head(read.data); });
      return;
    }
    if (refill_cycle_ == 0) refill_cycle_ = cycle + options_.starve;
    if (cycle < refill_cycle_) return;
    starving_ = false;
    refill_cycle_ = 0;
  }

  const int room = ring_ - 1 - outstanding;
  const int limit = options_.batch > 0 ? std::min(room, options_.batch) : room;
  int added = 0;
  while (added < limit && next_ < phase_descriptors_.size()) {
    const Descriptor& descriptor = descriptors_[phase_descriptors_[next_]];
    write_descriptor(descriptor);
    ++next_;
    ++added;
  }
  if (added > 0) {
    const int first = tail_;
    tail_ = (tail_ + added) % ring_;
    const size_t handed = next_;
    apb_.write(PRA_REG_RING_TAIL, static_cast<uint32_t>(tail_), [this, first, added, handed](const top::ApbResponse& write) {
      if (write.error) fail("PSLVERR on the RING_TAIL write");
      for (int count = 0; count < added; ++count) {
        slot_owner_[(first + count) % ring_] = phase_descriptors_[handed - added + count];
      }
      handed_ += added;
    });
    if (refusal_due_ && added >= 2) running_refusals(first, added);
    if (options_.starve > 0) starving_ = true;
    next_poll_ = cycle + kPollGap;
    return;
  }

  if (cycle >= next_poll_ && outstanding > 0) {
    // A doorbell that hands over nothing, while every slot but one is out
    if (options_.doorbell_full && room == 0) {
      apb_.write(PRA_REG_RING_TAIL, static_cast<uint32_t>(tail_), [this](const top::ApbResponse& write) {
        if (write.error) fail("PSLVERR on the RING_TAIL write to a full ring");
      });
      ++doorbells_;
    }
    apb_.read(PRA_REG_RING_HEAD, [this](const top::ApbResponse& read) { poll_head(read.data); });
    next_poll_ = cycle + kPollGap;
  }
}

// Work on the bus at the start of the cycle: a request waiting on AR, AW or
// W, or a burst without its last R beat or B response
bool Bench::bus_busy(const AxiRequest& request) const {
  return request.ar_valid || request.aw_valid || request.w_valid || memory_.reads_in_flight() > 0 ||
         memory_.writes_in_flight() > 0;
}

// Every completed access to RING_CTRL and RING_STATUS, whoever made it.
// IDLE = 1 needs every descriptor read to have retired and the bus to be
// quiet. IDLE = 0 with nothing in flight can only be a fetch that started
// before ENABLE was cleared and has not reached AR yet, so a descriptor read
// must follow before IDLE reads 1. We allow kQuietSlack cycles of quiet for
// that check, because the bench retires a skipped descriptor at its error
// response, which can be before the DMA does.
void Bench::observe_apb(const top::ApbRequest& request, const top::ApbResponse& response) {
  if (!request.select || !request.enable || !response.ready) return;
  const long cycle = dut_.cycle();

  if (!request.write && request.address == PRA_REG_RING_STATUS) {
    ++idle_reads_;
    const bool idle = response.data & PRA_RING_STATUS_IDLE;
    if (response.error || (response.data & ~PRA_RING_STATUS_IDLE) != 0) {
      fail("RING_STATUS read " + hex(response.data) + (response.error ? " with PSLVERR" : "") + " in cycle " +
           std::to_string(cycle));
    }
    if (idle && busy_) {
      fail("RING_STATUS.IDLE read 1 in cycle " + std::to_string(cycle) + " with " +
           std::to_string(in_flight_descriptors_) + " descriptors in flight, " +
           std::to_string(memory_.reads_in_flight()) + " reads and " + std::to_string(memory_.writes_in_flight()) +
           " writes outstanding");
    }
    if (idle && quiet_busy_cycle_ >= 0) {
      fail("RING_STATUS.IDLE read 0 in cycle " + std::to_string(quiet_busy_cycle_) +
           " with nothing in flight, and 1 in cycle " + std::to_string(cycle) + " without a descriptor read between");
    }
    quiet_busy_cycle_ = -1;
    for (size_t term = 0; term < idle_zero_terms_.size(); ++term) {
      idle_zero_terms_[term] += !idle && (busy_terms_ >> term & 1);
    }
    bus_only_idle_zero_ += !idle && busy_terms_ > 1 && (busy_terms_ & 1) == 0;
    const bool quiet = !busy_ && quiet_since_ >= 0 && cycle - quiet_since_ >= kQuietSlack;
    if (!idle && quiet && !enable_ && window_open_ >= 0 && cycle > window_open_) quiet_busy_cycle_ = cycle;
    if (!idle && !enable_ && idle_read_cycle_ >= 0) {
      fail("RING_STATUS.IDLE read 0 in cycle " + std::to_string(cycle) + " after 1 in cycle " +
           std::to_string(idle_read_cycle_) + ", with ENABLE clear throughout");
    }
    if (idle && !enable_ && idle_read_cycle_ < 0) idle_read_cycle_ = cycle;
    return;
  }

  if (!request.write || request.address != PRA_REG_RING_CTRL || (request.strobe & 1) == 0) return;
  const bool enable = request.data & PRA_RING_CTRL_ENABLE;
  const bool restart = request.data & PRA_RING_CTRL_RESTART;
  if (restart && (enable_ || enable || busy_) && !response.error) {
    fail("RESTART accepted in cycle " + std::to_string(cycle) + " with ENABLE " + std::to_string(enable_) +
         " before, " + std::to_string(enable) + " after and " + (busy_ ? "work in flight" : "the DMA idle"));
  }
  if (response.error) return;
  if (enable_ && !enable) {
    window_open_ = cycle;
    window_close_ = -1;
    window_reads_ = 0;
    ++windows_;
  }
  if (!enable_ && enable) {
    window_close_ = cycle;
    idle_read_cycle_ = -1;
    quiet_busy_cycle_ = -1;
  }
  enable_ = enable;
}

void Bench::poll_head(uint32_t value) {
  next_poll_ = dut_.cycle() + kPollGap;
  const int head = static_cast<int>(value & PRA_RING_PTR_MASK);
  const int outstanding = (tail_ - head_ + ring_) % ring_;
  const int advance = (head - head_ + ring_) % ring_;
  if (head >= ring_ || advance > outstanding) {
    fail("RING_HEAD read " + std::to_string(head) + " with head " + std::to_string(head_) + " and tail " +
         std::to_string(tail_));
    return;
  }
  for (int count = 0; count < advance; ++count) {
    const int slot = (head_ + count) % ring_;
    const int owner = slot_owner_[slot];
    if (owner >= 0 && !descriptors_[owner].status_done) {
      const std::string before = descriptors_[owner].status_misaligned
                                     ? " before it was read and every descriptor ahead of it had retired"
                                     : " before its status write had a response";
      fail("RING_HEAD passed descriptor " + std::to_string(owner) + before);
    }
    if (owner >= 0) descriptors_[owner].passed = true;
    slot_owner_[slot] = -1;
  }
  head_ = head;
}

void Bench::run_until(const std::function<bool()>& stop) {
  const long limit = 400000 + 1000 * options_.stimulus.vectors + 50L * options_.mem_latency * options_.jobs;
  while (!stop()) {
    step();
    if (stopped_) return;
    if (dut_.cycle() - progress_cycle_ > watchdog_) {
      fail("watchdog: no AXI progress for " + std::to_string(watchdog_) + " cycles (head " +
           std::to_string(head_) + ", tail " + std::to_string(tail_) + ")");
      stopped_ = true;
      return;
    }
    if (dut_.cycle() > limit) {
      fail("cycle limit of " + std::to_string(limit) + " reached");
      stopped_ = true;
      return;
    }
  }
}

// PHASES
// The reset of --reset-at hits a job in the middle third of the first batch,
// so that other jobs are in flight around it. The point inside the phase is
// drawn with a generator of its own. Plain --reset-mid keeps its fixed point,
// half of the sample words of the last job.
void Bench::draw_reset_point() {
  std::vector<int> first;
  for (const Descriptor& descriptor : descriptors_) {
    if (descriptor.phase == 0) first.push_back(descriptor.index);
  }
  if (options_.reset_at == ResetPoint::kNone) {
    options_.reset_at = ResetPoint::kSamples;
    reset_target_ = first.back();
    reset_count_ = descriptors_[reset_target_].y_words / 2;
    return;
  }

  std::mt19937_64 draw(options_.stimulus.seed * 0xbf58476d1ce4e5b9ull + 23);
  const size_t low = std::max<size_t>(1, first.size() / 3);
  const size_t high = std::max(low, 2 * first.size() / 3);
  reset_target_ = first[low + draw() % (high - low + 1)];
  const Descriptor& target = descriptors_[reset_target_];
  switch (options_.reset_at) {
    case ResetPoint::kDescriptor:
      reset_count_ = static_cast<int>(draw() % options_.mem_latency);
      break;
    case ResetPoint::kColumns:
      reset_count_ = 1 + static_cast<int>(draw() % (target.h_words - 1));
      break;
    case ResetPoint::kSamples:
      reset_count_ = 1 + static_cast<int>(draw() % (target.y_words - 1));
      break;
    case ResetPoint::kLlr:
      reset_count_ = 1 + static_cast<int>(draw() % std::max(1, target.records - 1));
      break;
    case ResetPoint::kAbort: {
      // A read error of the channel or sample part, placed when its burst is
      // issued, and the reset while the aborted job drains
      Descriptor& job = descriptors_[reset_target_];
      job.error = draw() % 2 ? BusError::kSamples : BusError::kColumns;
      job.error_response = draw() % 2 ? kSlvErr : kDecErr;
      const int words = job.error == BusError::kSamples ? job.y_words : job.h_words;
      job.error_burst = static_cast<int>(draw() % ((words + 3) / 4));
      job.error_beat = static_cast<int>(draw() % 3);
      if (job.error_beat == 2) job.error_beat = 2 + static_cast<int>(draw() % 4);
      reset_count_ = static_cast<int>(draw() % options_.mem_latency);
      break;
    }
    case ResetPoint::kDrain:
      reset_count_ = 1 + static_cast<int>(draw() % std::max(1, options_.mem_latency / 2));
      break;
    case ResetPoint::kStatus:
    case ResetPoint::kNone:
      reset_count_ = 0;
      break;
  }
}

bool Bench::reset_point_reached() const {
  const Descriptor& target = descriptors_[reset_target_];
  auto words_read = [](const std::vector<int>& reads) {
    int words = 0;
    for (int count : reads) words += count > 0;
    return words;
  };
  switch (options_.reset_at) {
    case ResetPoint::kDescriptor:
      return target.fetch_cycle >= 0 && dut_.cycle() - 1 - target.fetch_cycle >= reset_count_;
    case ResetPoint::kColumns:
      return words_read(target.h_reads) >= reset_count_;
    case ResetPoint::kSamples:
      return words_read(target.y_reads) >= reset_count_;
    case ResetPoint::kLlr:
      return target.next_record >= reset_count_;
    case ResetPoint::kStatus:
      return target.status_issued && !target.status_done;
    case ResetPoint::kAbort:
      return target.error_cycle >= 0 && dut_.cycle() - 1 - target.error_cycle >= reset_count_;
    case ResetPoint::kDrain:
      return takedown_ == Takedown::kDone || (disable_cycle_ >= 0 && dut_.cycle() - 1 - disable_cycle_ >= reset_count_);
    case ResetPoint::kNone:
      break;
  }
  return false;
}

// Reset, with an APB access whose access phase falls in the first cycle after
// reset. Its setup phase is driven in the last reset cycle. The access is a
// read of ID, or with --first-write a write of IRQ_ENABLE or RING_BASE_LO
// that the setup of the phase then reads back instead of writing, or a
// RESTART, which must be taken without effect.
void Bench::reset() {
  apb_.clear();
  bound_.clear();
  memory_.reset();
  data_reads_ = 0;
  data_read_high_water_ = 0;
  descriptor_reads_ = 0;
  error_cycles_.clear();
  irq_last_ = false;
  bus_error_bit_ = false;
  bus_error_count_ = 0;
  status_clear_cycle_ = -1;
  counter_clear_cycle_ = -1;
  collide_setup_ = -1;
  enable_ = false;
  window_open_ = -1;
  window_close_ = -1;
  window_reads_ = 0;
  in_flight_descriptors_ = 0;
  busy_ = false;
  quiet_since_ = -1;
  idle_read_cycle_ = -1;
  quiet_busy_cycle_ = -1;
  disable_cycle_ = -1;
  memory_.set_reset(true);
  dut_.set_reset(true);

  top::ApbRequest setup;
  setup.select = true;
  setup.address = PRA_REG_ID;
  setup.strobe = 0;
  const std::string& first_write = options_.stimulus.first_write;
  if (!first_write.empty()) {
    setup.write = true;
    setup.strobe = 0xF;
    setup.address = first_write == "ring-base" ? PRA_REG_RING_BASE_LO : PRA_REG_IRQ_ENABLE;
    setup.data = first_write == "ring-base" ? static_cast<uint32_t>(ring_base_) : irq_enable() | ~PRA_ST_ALL;
    if (first_write == "ring-restart") {
      setup.address = PRA_REG_RING_CTRL;
      setup.data = PRA_RING_CTRL_RESTART;
    }
  }
  for (int cycle = 0; cycle < kResetCycles; ++cycle) {
    dut_.set_apb(cycle == kResetCycles - 1 ? setup : top::ApbRequest{});
    const AxiResponse response = memory_.drive(dut_.cycle());
    dut_.set_axi(response);
    dut_.settle();
    if (dut_.apb().ready) fail("PREADY high in reset");
    const AxiRequest request = dut_.axi();
    dut_.tick();
    memory_.edge(request, response, dut_.cycle() - 1);
  }

  // First cycle after reset: nothing may be taken
  dut_.set_reset(false);
  memory_.set_reset(false);
  top::ApbRequest access = setup;
  access.enable = true;
  dut_.set_apb(access);
  AxiResponse response = memory_.drive(dut_.cycle());
  dut_.set_axi(response);
  dut_.settle();
  if (dut_.apb().ready) fail("PREADY high in the first cycle after reset");
  AxiRequest request = dut_.axi();
  dut_.tick();
  memory_.edge(request, response, dut_.cycle() - 1);

  // Second cycle: the extended access completes
  response = memory_.drive(dut_.cycle());
  dut_.set_axi(response);
  dut_.settle();
  const top::ApbResponse read = dut_.apb();
  if (!read.ready) {
    fail("PREADY low in the second cycle after reset");
  } else if (setup.write && read.error) {
    fail("PSLVERR on the " + first_write + " write after reset");
  } else if (!setup.write && (read.data != PRA_ID_VALUE || read.error)) {
    fail("ID read after reset returned " + hex(read.data));
  }
  request = dut_.axi();
  dut_.tick();
  memory_.edge(request, response, dut_.cycle() - 1);
  dut_.set_apb(top::ApbRequest{});
  progress_cycle_ = dut_.cycle();
}

// Ring state of a phase that starts at slot 0
void Bench::enter_phase(int phase) {
  phase_ = phase;
  phase_descriptors_.clear();
  for (const Descriptor& descriptor : descriptors_) {
    if (descriptor.phase == phase) phase_descriptors_.push_back(descriptor.index);
  }
  next_ = 0;
  tail_ = 0;
  head_ = 0;
  ring_ = ring_of_phase(phase);
  slot_owner_.assign(ring_, -1);
  handed_ = 0;
  first_read_cycle_ = -1;
  last_status_cycle_ = -1;
  engine_start_ = dut_.engine_counts();
}

void Bench::start_phase(int phase) {
  enter_phase(phase);
  tail_back_first_ = -1;
  toggle_ = Toggle::kRun;
  takedown_ = Takedown::kRun;
  first_counted_phase_ = phase;
  setup_done_ = false;
  starving_ = false;
  refill_cycle_ = 0;

  // SETUP
  apb_.read(PRA_REG_BUILD, [this](const top::ApbResponse& read) {
    if (read.data != kBuildValue || read.error) fail("BUILD read " + hex(read.data) + ", expected " + hex(kBuildValue));
  });
  const std::string& first_write = options_.stimulus.first_write;
  if (first_write == "irq-enable") {
    expect_written(PRA_REG_IRQ_ENABLE, "IRQ_ENABLE", irq_enable());
  } else {
    apb_.write(PRA_REG_IRQ_ENABLE, irq_enable());
  }
  if (first_write == "ring-restart") expect_written(PRA_REG_RING_CTRL, "RING_CTRL", 0);
  if (options_.restart != Restart::kNone || options_.reset_at == ResetPoint::kDrain) {
    expect_register(PRA_REG_RING_STATUS, "RING_STATUS", PRA_RING_STATUS_IDLE, "after reset");
  }

  // The lookaside build has no job queue, so a push is refused with cause 12
  apb_.read(PRA_REG_JOB_PUSH, [this](const top::ApbResponse& read) {
    const uint32_t cause = (read.data >> PRA_JOB_PUSH_CAUSE_SHIFT) & PRA_JOB_PUSH_CAUSE_MASK;
    const bool accepted = (read.data >> PRA_JOB_PUSH_ACCEPTED_SHIFT) & PRA_JOB_PUSH_ACCEPTED_MASK;
    if (!read.error || accepted || cause != PRA_CAUSE_NO_QUEUE) {
      fail("JOB_PUSH read " + hex(read.data) + " with PSLVERR " + std::to_string(read.error) +
           ", expected a refusal with cause 12");
    }
  });
  // Every setup write must be accepted
  const uint32_t base_low = static_cast<uint32_t>(ring_base_);
  if (first_write == "ring-base") {
    expect_written(PRA_REG_RING_BASE_LO, "RING_BASE_LO", base_low);
  } else if (options_.ring_refusal == RingRefusal::kBaseLow) {
    ring_write(PRA_REG_RING_BASE_LO, base_low | 0x3Fu, 0xF, false, base_low, "RING_BASE_LO with bits 5:0 set");
  } else {
    ring_write(PRA_REG_RING_BASE_LO, base_low, 0xF, false, base_low, "RING_BASE_LO");
  }
  ring_write(PRA_REG_RING_BASE_HI, static_cast<uint32_t>(ring_base_ >> 32), 0xF, false,
             static_cast<uint32_t>(ring_base_ >> 32), "RING_BASE_HI");
  setup_refusals();
  ring_write(PRA_REG_RING_SIZE, static_cast<uint32_t>(options_.ring), 0xF, false, options_.ring, "RING_SIZE");
  ring_write(PRA_REG_RING_TAIL, 0, 0xF, false, 0, "RING_TAIL");
  apb_.read(PRA_REG_RING_HEAD, [this](const top::ApbResponse& read) {
    if (read.data != 0) fail("RING_HEAD read " + std::to_string(read.data) + " after reset");
  });
  apb_.write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE, [this](const top::ApbResponse& write) {
    if (write.error) fail("PSLVERR on the RING_CTRL write of the setup");
    setup_done_ = true;
  });
  refusal_due_ = options_.ring_refusal == RingRefusal::kTailSize || options_.ring_refusal == RingRefusal::kTailBack ||
                 options_.ring_refusal == RingRefusal::kSizeEnabled ||
                 options_.ring_refusal == RingRefusal::kSizeBusy || options_.ring_refusal == RingRefusal::kStrobe;
}

// REFUSED RING WRITES
// A write with its expected PSLVERR, then a read of the register after it
void Bench::ring_write(uint32_t address, uint32_t data, uint32_t strobe, bool refused, uint32_t after,
                       const std::string& what) {
  top::ApbOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strobe = strobe;
  op.done = [this, refused, what, data, strobe](const top::ApbResponse& write) {
    if (write.error != refused) {
      fail(what + ": write of " + hex(data) + " with PSTRB " + hex(strobe) +
           (refused ? " completed without PSLVERR" : " completed with PSLVERR"));
    }
    ring_refusals_ += refused && write.error;
  };
  apb_.queue(std::move(op));
  ring_refusals_due_ += refused;
  apb_.read(address, [this, after, what](const top::ApbResponse& read) {
    if (read.data != after || read.error) fail(what + ": register read " + hex(read.data) + ", expected " + hex(after));
  });
}

void Bench::expect_ring_refused(const std::string& what) {
  apb_.read(PRA_REG_STATUS, [this, what](const top::ApbResponse& read) {
    if (!(read.data & PRA_ST_RING_REFUSED)) fail("STATUS.RING_REFUSED clear after " + what);
  });
  apb_.write(PRA_REG_STATUS, PRA_ST_RING_REFUSED);
  apb_.read(PRA_REG_STATUS, [this, what](const top::ApbResponse& read) {
    if (read.data & PRA_ST_RING_REFUSED) fail("STATUS.RING_REFUSED still set after its clear, " + what);
  });
}

// From reset the size is 0, so a tail and ENABLE are refused until the size
// is written, and the size itself must be at least 2 and written whole
void Bench::setup_refusals() {
  switch (options_.ring_refusal) {
    case RingRefusal::kEnableSmall:
      ring_write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE, 0xF, true, 0, "ENABLE with a size of 0");
      ring_write(PRA_REG_RING_TAIL, 0, 0xF, true, 0, "RING_TAIL with a size of 0");
      expect_ring_refused("ENABLE and a tail with a size of 0");
      break;
    case RingRefusal::kSizeSmall:
      ring_write(PRA_REG_RING_SIZE, 1, 0xF, true, 0, "RING_SIZE of 1");
      ring_write(PRA_REG_RING_SIZE, 0, 0xF, true, 0, "RING_SIZE of 0");
      expect_ring_refused("sizes of 1 and 0");
      break;
    case RingRefusal::kStrobe:
      ring_write(PRA_REG_RING_SIZE, static_cast<uint32_t>(options_.ring), 0x1, true, 0, "RING_SIZE with PSTRB 0x1");
      ring_write(PRA_REG_RING_SIZE, static_cast<uint32_t>(options_.ring), 0xE, true, 0, "RING_SIZE with PSTRB 0xe");
      expect_ring_refused("size writes by byte");
      break;
    default:
      break;
  }
}

// Right after a tail write that handed over the slots from first on, none of
// them can have retired, so RING_HEAD is at first or behind it
void Bench::running_refusals(int first, int added) {
  refusal_due_ = false;
  const uint32_t tail = static_cast<uint32_t>(tail_);
  const uint32_t ring = static_cast<uint32_t>(options_.ring);
  const uint32_t base_low = static_cast<uint32_t>(ring_base_);
  switch (options_.ring_refusal) {
    case RingRefusal::kTailSize:
      ring_write(PRA_REG_RING_TAIL, ring, 0xF, true, tail, "RING_TAIL at the size");
      ring_write(PRA_REG_RING_TAIL, 0xFFFF, 0xF, true, tail, "RING_TAIL of 0xffff");
      expect_ring_refused("tails at and above the size");
      break;
    case RingRefusal::kTailBack:
      ring_write(PRA_REG_RING_TAIL, static_cast<uint32_t>(first), 0xF, true, tail,
                 "RING_TAIL moved back by " + std::to_string(added));
      ring_write(PRA_REG_RING_TAIL, (tail + ring - 1) % ring, 0xF, true, tail, "RING_TAIL moved back by 1");
      expect_ring_refused("tails moved back");
      if (added >= 3) tail_back_first_ = first;
      break;
    case RingRefusal::kSizeEnabled:
      ring_write(PRA_REG_RING_SIZE, ring, 0xF, true, ring, "RING_SIZE while enabled");
      ring_write(PRA_REG_RING_BASE_LO, base_low + 0x1000, 0xF, true, base_low, "RING_BASE_LO while enabled");
      ring_write(PRA_REG_RING_BASE_HI, 0, 0x0, true, static_cast<uint32_t>(ring_base_ >> 32),
                 "RING_BASE_HI without strobes while enabled");
      expect_ring_refused("size and base writes while enabled");
      break;
    case RingRefusal::kSizeBusy:
      ring_write(PRA_REG_RING_CTRL, 0, 0xF, false, 0, "ENABLE cleared with descriptors in flight");
      ring_write(PRA_REG_RING_SIZE, ring, 0xF, true, ring, "RING_SIZE with descriptors in flight");
      ring_write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE, 0xF, false, PRA_RING_CTRL_ENABLE, "ENABLE set again");
      expect_ring_refused("a size write with descriptors in flight");
      break;
    case RingRefusal::kStrobe:
      ring_write(PRA_REG_RING_TAIL, tail, 0x1, true, tail, "RING_TAIL with PSTRB 0x1");
      ring_write(PRA_REG_RING_TAIL, tail, 0x2, true, tail, "RING_TAIL with PSTRB 0x2");
      expect_ring_refused("tail writes by byte");
      break;
    default:
      break;
  }
}

// Once three descriptors of the batch have been read, a tail one slot past
// the start of the batch lies behind the fetch index. Taken, it would let
// the DMA run on round the ring into slots that were not handed over.
bool Bench::tail_back_refusals() {
  if (tail_back_first_ < 0) return false;
  int fetched = 0;
  for (int count = 0; count < 3; ++count) {
    const int owner = slot_owner_[(tail_back_first_ + count) % ring_];
    fetched += owner >= 0 && descriptors_[owner].fetched;
  }
  if (fetched < 3) return true;
  const uint32_t tail = static_cast<uint32_t>(tail_);
  const uint32_t behind = static_cast<uint32_t>((tail_back_first_ + 1) % ring_);
  tail_back_first_ = -1;
  ring_write(PRA_REG_RING_TAIL, behind, 0xF, true, tail, "RING_TAIL moved back behind the fetch index");
  expect_ring_refused("a tail moved back behind the fetch index");
  return true;
}

// Once the ring has drained, a disabled ring takes a size again
void Bench::drained_resize() {
  if (options_.ring_refusal != RingRefusal::kSizeBusy) return;
  const uint32_t ring = static_cast<uint32_t>(options_.ring);
  ring_write(PRA_REG_RING_CTRL, 0, 0xF, false, 0, "ENABLE cleared on the drained ring");
  ring_write(PRA_REG_RING_SIZE, ring, 0xF, false, ring, "RING_SIZE on the drained ring");
  ring_write(PRA_REG_RING_CTRL, PRA_RING_CTRL_ENABLE, 0xF, false, PRA_RING_CTRL_ENABLE, "ENABLE set on the drained ring");
}

uint32_t Bench::irq_enable() const { return options_.irq_bus_error ? PRA_ST_BUS_ERROR : PRA_ST_ALL; }

void Bench::expect_register(uint32_t address, const std::string& name, uint32_t value, const std::string& when) {
  apb_.read(address, [this, name, value, when](const top::ApbResponse& read) {
    if (read.data != value || read.error) {
      fail(name + " read " + hex(read.data) + (read.error ? " with PSLVERR" : "") + " " + when + ", expected " +
           hex(value));
    }
  });
}

void Bench::expect_written(uint32_t address, const char* name, uint32_t value) {
  apb_.read(address, [this, name, value](const top::ApbResponse& read) {
    if (read.data != value || read.error) {
      fail(std::string(name) + " read " + hex(read.data) + " after its write in the first cycle after reset, " +
           "expected " + hex(value));
    }
  });
}

bool Bench::phase_done() const {
  if (next_ < phase_descriptors_.size() || head_ != tail_ || !apb_.idle()) return false;
  for (int index : phase_descriptors_) {
    if (!descriptors_[index].status_done) return false;
  }
  return true;
}

// The counters cover every batch since the last reset, because a restart
// keeps them
void Bench::check_registers() {
  std::vector<int> counted;
  for (const Descriptor& descriptor : descriptors_) {
    if (descriptor.phase >= first_counted_phase_ && descriptor.phase <= phase_ && !descriptor.dropped) {
      counted.push_back(descriptor.index);
    }
  }

  // A sample error delivers the REs whose beats all came before it
  top::StatTotals expected;
  int refused = 0;
  int errors = 0;
  int desc_errors = 0;
  int skipped = 0;
  int unwritten = 0;
  for (int index : counted) {
    const Descriptor& descriptor = descriptors_[index];
    if (descriptor.plan < 0) {
      ++refused;
      unwritten += descriptor.status_misaligned;
      continue;
    }
    const top::GroupPlan& plan = stimulus_.plans()[descriptor.plan];
    errors += descriptor.injected + descriptor.status_injected;
    desc_errors += aborts(descriptor) || descriptor.skipped;
    skipped += descriptor.skipped;
    if (descriptor.error != BusError::kNone && !descriptor.injected) {
      fail("the bus error planned on descriptor " + std::to_string(index) + " was never injected");
    }
    if (descriptor.status_error && !descriptor.status_injected) {
      fail("the status write error planned on descriptor " + std::to_string(index) + " was never injected");
    }
    if (descriptor.skipped || (descriptor.injected && descriptor.error == BusError::kColumns)) continue;
    if (descriptor.injected && descriptor.error == BusError::kSamples) {
      top::add_totals(expected, plan, descriptor.max_delivered);
    } else {
      top::add_totals(expected, plan, plan.re_count);
    }
  }

  auto expect_value = [this](uint32_t address, const char* name, long value) {
    apb_.read(address, [this, name, value](const top::ApbResponse& read) {
      registers_.push_back(std::string(name) + " " + std::to_string(read.data) + " (expected " + std::to_string(value) + ")");
      if (read.error || static_cast<long>(read.data) != value) {
        fail(std::string(name) + " read " + std::to_string(read.data) + ", expected " + std::to_string(value));
      }
    });
  };
  const long descriptors = static_cast<long>(counted.size());
  expect_value(PRA_REG_CNT_VECTORS, "CNT_VECTORS", expected.vectors);
  expect_value(PRA_REG_CNT_RETRY, "CNT_RETRY", expected.retries);
  expect_value(PRA_REG_CNT_FALLBACK, "CNT_FALLBACK", expected.fallbacks);
  expect_value(PRA_REG_CNT_DROPPED, "CNT_DROPPED", expected.dropped);
  expect_value(PRA_REG_CNT_RANK_DEF, "CNT_RANK_DEF", expected.rank_deficient);
  expect_value(PRA_REG_CNT_FRAMING, "CNT_FRAMING", 0);
  expect_value(PRA_REG_CNT_REFUSED, "CNT_REFUSED", 1);
  expect_value(PRA_REG_CNT_BUS_ERROR, "CNT_BUS_ERROR", options_.collide == Collide::kCounter ? bus_error_count_ : errors);
  expect_value(PRA_REG_CNT_DESC_DONE, "CNT_DESC_DONE", descriptors - skipped - unwritten);
  expect_value(PRA_REG_CNT_DESC_ERROR, "CNT_DESC_ERROR", refused + desc_errors);
  expect_value(PRA_REG_PUSH_CAUSE, "PUSH_CAUSE", PRA_CAUSE_NO_QUEUE);
  expect_value(PRA_REG_QUEUE, "QUEUE", 0);
  expect_value(PRA_REG_RING_HEAD, "RING_HEAD", tail_);
  expect_value(PRA_REG_DMA_RD_OUT, "DMA_RD_OUT", 0);
  expect_value(PRA_REG_DMA_WR_OUT, "DMA_WR_OUT", 0);
  const long high_water = memory_.read_high_water();
  expect_value(PRA_REG_DMA_RD_HWM, "DMA_RD_HWM", high_water);
  apb_.read(PRA_REG_DMA_RD_HWM, [this](const top::ApbResponse& read) { rd_hwm_register_ = read.data; });

  // STATUS against the events, and irq_o against STATUS
  uint32_t status = PRA_ST_PUSH_REFUSED;
  if (descriptors - skipped - unwritten > 0) status |= PRA_ST_DESC_DONE;
  if (refused + desc_errors > 0) status |= PRA_ST_DESC_ERROR;
  if (errors > 0) status |= PRA_ST_BUS_ERROR;
  if (expected.retries > 0) status |= PRA_ST_RETRY;
  if (expected.fallbacks > 0) status |= PRA_ST_FALLBACK;
  if (expected.dropped > 0) status |= PRA_ST_PATHS_DROPPED;
  if (expected.rank_deficient > 0) status |= PRA_ST_RANK_DEFICIENT;
  // Firmware clears BUS_ERROR after every interrupt with --irq-bus-error, so
  // there the bit follows irq_o instead
  apb_.read(PRA_REG_STATUS, [this, status](const top::ApbResponse& read) {
    uint32_t expected = status;
    if (options_.irq_bus_error) expected = (status & ~PRA_ST_BUS_ERROR) | (dut_.irq() ? PRA_ST_BUS_ERROR : 0u);
    registers_.push_back("STATUS " + hex(read.data) + " (expected " + hex(expected) + ")");
    if (read.data != expected) fail("STATUS read " + hex(read.data) + ", expected " + hex(expected));
    const uint32_t enabled = options_.irq_bus_error ? PRA_ST_BUS_ERROR : PRA_ST_ALL;
    if (dut_.irq() != ((read.data & enabled) != 0)) fail("irq_o does not follow STATUS and IRQ_ENABLE");
  });
}

// Every good descriptor has its status and records, and each data word was
// read once. The memory holds what the DMA wrote.
void Bench::check_buffers(const std::vector<int>& batch) {
  for (int index : batch) {
    const Descriptor& descriptor = descriptors_[index];
    const std::string name = "descriptor " + std::to_string(index);
    if (descriptor.dropped) {
      int reads = 0;
      for (int count : descriptor.h_reads) reads += count;
      for (int count : descriptor.y_reads) reads += count;
      if (descriptor.status_writes > 0 || reads > 0 || descriptor.next_record > 0) {
        fail(name + " was dropped by the restart but has data reads or writes");
      }
      const uint32_t stored = memory_.read32(descriptor.status_addr);
      if (stored != descriptor.old_status) fail(name + " was dropped but its status buffer changed to " + hex(stored));
      continue;
    }
    const int status_writes = descriptor.skipped || descriptor.status_misaligned ? 0 : 1;
    if (descriptor.status_writes != status_writes) {
      fail(name + " has " + std::to_string(descriptor.status_writes) + " status writes, expected " +
           std::to_string(status_writes));
    }

    // Not a byte of the line holding a misaligned STATUS_ADDR may change
    if (descriptor.status_misaligned) {
      const uint64_t line = descriptor.status_addr & ~63ull;
      Beat stored;
      memory_.read(line, stored.data(), stored.size());
      for (int byte = 0; byte < kBeatBytes; ++byte) {
        if (stored[byte] == descriptor.old_status_line[byte]) continue;
        fail(name + " (" + descriptor.fault + ") had byte " + std::to_string(byte) + " of the line at " + hex(line) +
             " changed from " + hex(descriptor.old_status_line[byte]) + " to " + hex(stored[byte]));
        break;
      }
      if (descriptor.fetched && !descriptor.passed) fail("RING_HEAD was never read past " + name);
    }
    if (descriptor.plan < 0) continue;

    const bool complete = !aborts(descriptor) && !descriptor.skipped;
    for (int word = 0; word < descriptor.h_words; ++word) {
      const int reads = descriptor.h_reads[word];
      if (reads > 1 || (complete && reads != 1)) {
        fail(name + " channel word " + std::to_string(word) + " read " + std::to_string(reads) + " times");
        break;
      }
    }
    for (int word = 0; word < descriptor.y_words; ++word) {
      const int reads = descriptor.y_reads[word];
      if (reads > 1 || (complete && reads != 1)) {
        fail(name + " sample word " + std::to_string(word) + " read " + std::to_string(reads) + " times");
        break;
      }
    }
    if (descriptor.skipped) {
      int reads = 0;
      for (int count : descriptor.h_reads) reads += count;
      for (int count : descriptor.y_reads) reads += count;
      if (reads > 0 || descriptor.records_okay > 0) fail(name + " was skipped but has data reads or LLR writes");
    }
    if (complete && descriptor.records_okay != descriptor.records) {
      fail(name + " has " + std::to_string(descriptor.records_okay) + " of " + std::to_string(descriptor.records) +
           " records");
    }

    // A status write answered with an error leaves the old contents
    const uint32_t stored = memory_.read32(descriptor.status_addr);
    if (descriptor.skipped || descriptor.status_injected ||
        (descriptor.injected && descriptor.error == BusError::kStatus)) {
      if (stored != descriptor.old_status) fail(name + " status buffer changed to " + hex(stored));
    } else if (!(stored & PRA_DSTAT_DONE)) {
      fail(name + " status in memory lacks DONE: " + hex(stored));
    }
  }
}

// RESULTS
void Bench::report() {
  std::printf("\nLLR mismatches against the model: %ld (in %ld of %ld records)\n", scoreboard_.mismatches(),
              scoreboard_.mismatched_records(), scoreboard_.records());
  const double bits = std::max(1L, scoreboard_.bits());
  std::printf("hard-decision BER: %.4e (%ld errors in %ld bits), model best leaf %.4e\n",
              scoreboard_.bit_errors() / bits, scoreboard_.bit_errors(), scoreboard_.bits(),
              scoreboard_.model_bit_errors() / bits);

  // Descriptors of the last phase
  int done = 0;
  int refused = 0;
  int aborted = 0;
  int skipped = 0;
  int unwritten = 0;
  long vectors = 0;
  for (int index : phase_descriptors_) {
    const Descriptor& descriptor = descriptors_[index];
    done += descriptor.status_writes;
    unwritten += descriptor.status_misaligned;
    refused += descriptor.plan < 0;
    aborted += aborts(descriptor);
    skipped += descriptor.skipped;
    if (descriptor.plan >= 0 && !aborts(descriptor) && !descriptor.skipped) vectors += descriptor.records;
    if (descriptor.injected) {
      std::printf("bus error (%s) on %s at %s, descriptor %d (seq %d), %d records written%s\n",
                  descriptor.error_response == kSlvErr ? "SLVERR" : "DECERR", bus_error_name(descriptor.error),
                  hex(descriptor.error_address).c_str(), index, descriptor.seq, descriptor.records_okay,
                  descriptor.status_injected ? ", then on B of the status write" : "");
    }
  }
  std::printf("descriptors: %zu, status written %d, refused %d (%d with a misaligned STATUS_ADDR), aborted %d, "
              "skipped %d\n",
              phase_descriptors_.size(), done, refused, unwritten, aborted, skipped);

  // REACTION TO ERRORS
  auto reaction = [](long cycles) { return cycles < 0 ? std::string("none") : "+" + std::to_string(cycles); };
  std::printf("requests raised after the error response of their job: reads %s, LLR writes %s (at most +%ld)\n",
              reaction(read_reaction_).c_str(), reaction(write_reaction_).c_str(), kAbortCycles);
  std::printf("aborts with requests of the job still due: %d on reads, %d on LLR writes\n", reads_due_, writes_due_);
  if (options_.irq_bus_error) {
    std::printf("irq_o: %d rises, %d error responses timed at +%ld, CNT_BUS_ERROR read %d times after a rise\n",
                irq_rises_, irq_timed_, kIrqCycles, count_reads_);
  }

  // REQUESTS THAT MEET
  if (options_.collide != Collide::kNone) {
    const char* what = options_.collide == Collide::kStatus ? "STATUS.BUS_ERROR set" : "CNT_BUS_ERROR nonzero";
    std::printf("timed clears (%s): %d one cycle after an error response, %d of them read back %s, %d two cycles "
                "after, %d read back %s, %d not timed because an APB transfer was under way\n",
                collide_name(options_.collide), collide_hits_[1], collide_kept_[1], what, collide_hits_[2],
                collide_kept_[2], what, collide_missed_);
    if (collide_hits_[1] < 2 || collide_hits_[2] < 2) {
      fail("fewer than two timed clears at each offset after the error responses");
    }
  }
  if (options_.disable_mid > 0) {
    std::printf("RING_CTRL.ENABLE cleared %d times, %d with a wait until idle; descriptor reads taken after the "
                "clearing write: %d\n",
                toggles_, long_disables_, fetched_after_disable_);
    if (toggles_ < options_.disable_mid) fail("ENABLE was cleared " + std::to_string(toggles_) + " times, fewer than " +
                                              std::to_string(options_.disable_mid));
  }
  if (windows_ > 0) {
    std::printf("writes clearing ENABLE: %d, at most %d descriptor reads taken on AR after one of them (at most %d "
                "allowed), RING_STATUS read %d times\n",
                windows_, most_window_reads_, kLateReads, idle_reads_);
  }
  if (options_.restart != Restart::kNone) {
    std::printf("ring restart %s: %d RESTART writes refused while the DMA was busy\n", restart_name(options_.restart),
                restarts_refused_busy_);
    std::printf("  busy term at the access          refused RESTART  RING_STATUS read 0\n");
    for (size_t term = 0; term < refused_terms_.size(); ++term) {
      std::printf("  %-32s %15d  %18d\n", kBusyTerms[term], refused_terms_[term], idle_zero_terms_[term]);
      if (options_.restart == Restart::kBusy && refused_terms_[term] == 0) {
        fail(std::string("no RESTART was refused with ") + kBusyTerms[term]);
      }
    }
    std::printf("RING_STATUS read 0 with every descriptor retired and the bus still busy: %d times\n",
                bus_only_idle_zero_);

    // With one job at a time the aborted job retires with its reads still open
    if (options_.restart == Restart::kBusError && options_.starve > 0 && bus_only_idle_zero_ == 0) {
      fail("RING_STATUS was never read with every descriptor retired and reads of the aborted job open");
    }
  }
  if (options_.doorbell_full) {
    std::printf("RING_TAIL rewritten with its own value while the ring was full: %d times\n", doorbells_);
    if (doorbells_ == 0) fail("the ring was never full when firmware polled");
  }

  // THROUGHPUT
  const long window = last_status_cycle_ > first_read_cycle_ ? last_status_cycle_ - first_read_cycle_ : 0;
  std::printf("\ncycles per vector per engine (window of %ld cycles from the first AR to the last status write)\n",
              window);
  std::printf("  engine  vectors  cycles per vector\n");
  for (int engine = 0; engine < kEngines; ++engine) {
    const uint64_t count = engine_end_[engine] - engine_start_[engine];
    std::printf("  %6d  %7llu  %17.2f\n", engine, static_cast<unsigned long long>(count),
                count ? static_cast<double>(window) / count : 0.0);
  }
  const double per_engine = vectors ? static_cast<double>(window) * kEngines / vectors : 0.0;
  const std::string throughput_miss = top::throughput_verdict(
      per_engine, " over " + std::to_string(vectors) + " vectors", options_.stimulus.max_cycles_per_vector);
  if (!throughput_miss.empty()) fail(throughput_miss);

  std::printf("\nread bursts in flight: high-water mark %d in the harness, DMA_RD_HWM %u\n",
              memory_.read_high_water(), rd_hwm_register_);
  std::printf("data read bursts in flight, descriptor reads left out: high-water mark %d\n", data_read_high_water_);
  std::printf("bursts: %ld reads, %ld writes, memory latency %d cycles, stalls %d%%\n", memory_.read_bursts(),
              memory_.write_bursts(), options_.mem_latency, options_.stimulus.backpressure);
  if (options_.min_in_flight > 0 && memory_.read_high_water() < options_.min_in_flight) {
    fail("read bursts in flight peaked at " + std::to_string(memory_.read_high_water()) + ", below " +
         std::to_string(options_.min_in_flight));
  }

  if (options_.ring_refusal != RingRefusal::kNone) {
    std::printf("\nring writes refused: %d of %d (%s)\n", ring_refusals_, ring_refusals_due_,
                ring_refusal_name(options_.ring_refusal));
    const bool none_due = options_.ring_refusal == RingRefusal::kBaseLow;
    if (ring_refusals_ != ring_refusals_due_ || (ring_refusals_due_ == 0) != none_due) {
      fail("ring refusal case: " + std::to_string(ring_refusals_) + " of " + std::to_string(ring_refusals_due_) +
           " writes refused");
    }
  }

  std::printf("\nregisters:\n");
  for (const std::string& line : registers_) std::printf("  %s\n", line.c_str());
}

// The reset must fall inside the phase it was drawn for, with the traffic
// around it printed
void Bench::check_reset_point() {
  const Descriptor& target = descriptors_[reset_target_];
  int channel = 0;
  int samples = 0;
  for (int reads : target.h_reads) channel += reads > 0;
  for (int reads : target.y_reads) samples += reads > 0;
  bool inside = reset_point_reached();
  switch (options_.reset_at) {
    case ResetPoint::kDescriptor:
      inside = inside && !target.fetch_answered;
      break;
    case ResetPoint::kColumns:
      inside = inside && channel < target.h_words && samples == 0;
      break;
    case ResetPoint::kSamples:
      inside = inside && samples < target.y_words;
      break;
    case ResetPoint::kLlr:
      inside = inside && target.next_record < target.records && !target.status_issued;
      break;
    case ResetPoint::kAbort:
      inside = inside && !target.status_issued;
      break;
    case ResetPoint::kDrain:
      inside = takedown_ != Takedown::kDone && disable_cycle_ >= 0 &&
               (in_flight_descriptors_ > 0 || memory_.reads_in_flight() > 0 || memory_.writes_in_flight() > 0);
      std::printf("reset %ld cycles after the write that cleared ENABLE in cycle %ld, %d descriptors in flight\n",
                  dut_.cycle() - disable_cycle_, disable_cycle_, in_flight_descriptors_);
      break;
    case ResetPoint::kStatus:
    case ResetPoint::kNone:
      break;
  }

  int finished = 0;
  for (int index : phase_descriptors_) finished += descriptors_[index].status_done;
  const bool drain = options_.reset_at == ResetPoint::kDrain;
  const std::string where = std::string(reset_point_name(options_.reset_at)) +
                            (drain ? "" : " of descriptor " + std::to_string(reset_target_));
  std::printf("reset in the %s at cycle %ld: %d of %zu descriptors finished, %ld records checked, "
              "%d read and %d write bursts in flight\n",
              where.c_str(), dut_.cycle(), finished, phase_descriptors_.size(), scoreboard_.records(),
              memory_.reads_in_flight(), memory_.writes_in_flight());
  if (!inside) fail("the reset missed the " + where);
}

// Every register from reset. No AXI request may rise, because the ring is
// never enabled with a descriptor to fetch.
int Bench::run_register_check() {
  top::RegisterCheck check(apb_, [this](const std::string& text) { fail(text); }, [this]() { return dut_.irq(); });
  reset();
  drain_ = true;
  check.run(options_.stimulus.register_map, "lookaside", [this]() {
    step();
    return !stopped_;
  });
  if (failures_.empty()) {
    std::printf("pra_sim: PASS\n");
    return 0;
  }
  std::printf("pra_sim: FAIL (%zu failures, first: %s)\n", failures_.size(), failures_.front().c_str());
  return 1;
}

int Bench::run() {
  if (!options_.stimulus.register_map.empty()) return run_register_check();
  const bool restarts = options_.restart != Restart::kNone;
  const int phases = options_.stimulus.reset_mid || restarts ? 2 : 1;
  for (int phase = 0; phase < phases && !stopped_; ++phase) {
    // Nothing of an earlier batch may be touched after the reset or restart
    for (Descriptor& descriptor : descriptors_) descriptor.dead = descriptor.phase < phase;
    if (phase > 0 && restarts) {
      resume_phase(phase);
    } else {
      reset();
      start_phase(phase);
    }
    if (phase + 1 < phases && restarts) {
      run_until([this]() { return (takedown_ == Takedown::kDone && apb_.idle()) || phase_done(); });
      if (stopped_) break;
      if (takedown_ != Takedown::kDone) {
        fail("the first batch finished before the ring was taken down");
        break;
      }
      check_buffers(phase_descriptors_);
      continue;
    }
    if (phase + 1 < phases) {
      run_until([this]() { return reset_point_reached() || phase_done(); });
      if (stopped_) break;
      check_reset_point();
      continue;
    }
    run_until([this]() { return phase_done(); });
    if (stopped_) break;

    drained_resize();
    check_registers();
    run_until([this]() { return apb_.idle(); });
    check_buffers(phase_descriptors_);
    drain_ = true;
    const long drain_end = dut_.cycle() + kDrainCycles;
    progress_cycle_ = dut_.cycle();
    run_until([&]() { return dut_.cycle() >= drain_end; });
  }

  if (scoreboard_.mismatches() > 0) fail(std::to_string(scoreboard_.mismatches()) + " LLR mismatches");
  for (const std::string& problem : bound_.problems()) fail("latency bound: " + problem);
  if (scoreboard_.records() > 0 && bound_.checked() == 0) fail("latency bound: no ROB write was seen");
  report();
  std::printf("latency bound: %ld vectors checked, largest latency %ld cycles, largest latency / bound %.3f\n",
              bound_.checked(), bound_.largest_latency(), bound_.largest_ratio());
  std::printf("stage bound: largest latency from admission %ld cycles, largest latency / bound %.3f, "
              "most vectors ahead %d\n",
              bound_.stage_largest_latency(), bound_.stage_largest_ratio(), bound_.stage_most_ahead());
  std::printf("\nwatchdog: %ld cycles without AXI progress (%s)\n", watchdog_,
              options_.stimulus.watchdog_given ? "given" : "derived from the jobs");
  std::printf("cycles simulated: %ld\n", dut_.cycle());
  if (failures_.empty()) {
    std::printf("pra_sim: PASS\n");
    return 0;
  }
  std::printf("pra_sim: FAIL (%zu failures, first: %s)\n", failures_.size(), failures_.front().c_str());
  return 1;
}

}  // namespace lookaside
