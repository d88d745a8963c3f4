#include "register_check.h"

#include <cstdio>
#include <fstream>
#include <set>
#include <sstream>

namespace top {

namespace {

constexpr uint32_t kAddressSpace = 0x1000;
constexpr long kCheckCycles = 50000;  // the accesses take about 2,600 cycles
constexpr uint32_t kPattern = 0xA5A5A5A5u;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

std::vector<std::string> split(const std::string& line) {
  std::vector<std::string> cells;
  std::stringstream stream(line);
  std::string cell;
  while (std::getline(stream, cell, '\t')) cells.push_back(cell);
  return cells;
}

bool number(const std::string& text, uint32_t& value) {
  if (text.empty()) return false;
  size_t used = 0;
  try {
    value = static_cast<uint32_t>(std::stoul(text, &used, 0));
  } catch (...) {
    return false;
  }
  return used == text.size();
}

}  // namespace

uint32_t RegisterEntry::mask() const {
  uint32_t value = 0;
  for (const RegisterField& entry : fields) {
    value |= static_cast<uint32_t>((1ull << entry.width) - 1) << entry.lsb;
  }
  return value;
}

RegisterCheck::RegisterCheck(ApbMaster& apb, std::function<void(const std::string&)> fail, std::function<bool()> irq)
    : apb_(apb), fail_(std::move(fail)), irq_(std::move(irq)) {}

// TABLE
bool RegisterCheck::load(const std::string& path, const std::string& variant) {
  variant_ = variant;
  std::ifstream in(path);
  if (!in) {
    fail_("cannot read the register table " + path);
    return false;
  }
  std::string line;
  int number_of_line = 0;
  bool good = true;
  while (std::getline(in, line)) {
    ++number_of_line;
    if (line.empty() || line[0] == '#') continue;
    const std::vector<std::string> cells = split(line);
    uint32_t first = 0;
    uint32_t second = 0;
    bool parsed = false;
    if (cells.size() == 5 && cells[0] == "register" && number(cells[1], first)) {
      registers_.push_back({first, cells[2], cells[3], cells[4], {}});
      parsed = cells[3] == "RO" || cells[3] == "RW" || cells[3] == "RC" || cells[3] == "W1C" || cells[3] == "RO/WC";
      parsed = parsed && (cells[4] == "input" || cells[4] == "build" || number(cells[4], second));
    } else if (cells.size() == 5 && cells[0] == "field" && number(cells[3], first) && number(cells[4], second)) {
      parsed = !registers_.empty() && registers_.back().name == cells[1] && first + second <= 32 && second > 0;
      if (parsed) registers_.back().fields.push_back({cells[2], static_cast<int>(first), static_cast<int>(second)});
    } else if (cells.size() == 3 && cells[0] == "build" && number(cells[2], first)) {
      build_[cells[1]] = first;
      parsed = true;
    } else if (cells.size() == 3 && cells[0] == "cause" && number(cells[2], first)) {
      causes_[cells[1]] = first;
      parsed = true;
    }
    if (!parsed) {
      fail_("register table line " + std::to_string(number_of_line) + " not understood: " + line);
      good = false;
    }
  }
  if (build_override_) build_[variant] = *build_override_;
  if (registers_.empty() || build_.count(variant) == 0) {
    fail_("register table " + path + " has no registers or no BUILD value of the " + variant + " build");
    good = false;
  }
  return good;
}

const RegisterEntry& RegisterCheck::find(const std::string& name) const {
  for (const RegisterEntry& entry : registers_) {
    if (entry.name == name) return entry;
  }
  fail_("register " + name + " is not in the table");
  static const RegisterEntry missing;
  return missing;
}

// Places a value in a field of a register, as firmware would from the table
uint32_t RegisterCheck::field(const std::string& name, const std::string& field_name, uint32_t value) const {
  for (const RegisterField& entry : find(name).fields) {
    if (entry.name == field_name) return (value & static_cast<uint32_t>((1ull << entry.width) - 1)) << entry.lsb;
  }
  fail_("field " + name + "." + field_name + " is not in the table");
  return 0;
}

// Registers that show an input read zero while nothing has run since reset
uint32_t RegisterCheck::reset_value(const RegisterEntry& entry) const {
  if (entry.reset == "input") return 0;
  if (entry.reset == "build") return build_.at(variant_);
  uint32_t value = 0;
  number(entry.reset, value);
  return value;
}

// ACCESSES
void RegisterCheck::expect(uint32_t address, uint32_t value, bool error, const std::string& what) {
  ++accesses_;
  apb_.read(address, [this, address, value, error, what](const ApbResponse& read) {
    if (read.data != value || read.error != error) {
      fail_(what + ": read of " + hex(address) + " gave " + hex(read.data) + (read.error ? " with" : " without") +
            " PSLVERR, expected " + hex(value) + (error ? " with" : " without") + " PSLVERR");
    }
  });
}

void RegisterCheck::write(uint32_t address, uint32_t data, uint32_t strobe, bool error) {
  ++accesses_;
  ApbOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strobe = strobe;
  op.done = [this, address, data, strobe, error](const ApbResponse& response) {
    if (response.error != error) {
      fail_("write of " + hex(data) + " with PSTRB " + std::to_string(strobe) + " to " + hex(address) +
            (error ? " completed without PSLVERR" : " completed with PSLVERR"));
    }
  };
  apb_.queue(std::move(op));
}

// Checked when the next read completes, two or more cycles after the
// access before it
void RegisterCheck::expect_irq(bool high, const std::string& what) {
  ++accesses_;
  apb_.read(find("ID").offset, [this, high, what](const ApbResponse&) {
    if (irq_() != high) fail_(std::string("irq_o ") + (high ? "low" : "high") + " " + what);
  });
}

void RegisterCheck::run(const std::string& path, const std::string& variant, const std::function<bool()>& step) {
  if (load(path, variant)) queue();
  long cycles = 0;
  while (!apb_.idle() && cycles < kCheckCycles && step()) ++cycles;
  if (!apb_.idle()) fail_("register check unfinished after " + std::to_string(cycles) + " cycles");
  std::printf("register check: %zu registers, %ld unmapped offsets, %ld accesses, %ld cycles\n", registers_.size(),
              unmapped_, accesses_, cycles);
}

// SEQUENCE
void RegisterCheck::queue() {
  check_resets();
  check_read_only();
  check_read_write();
  check_unmapped();
  check_push();
}

// A read of JOB_PUSH pushes, so it is left to check_push
void RegisterCheck::check_resets() {
  for (const RegisterEntry& entry : registers_) {
    if (entry.access == "RC") continue;
    expect(entry.offset, reset_value(entry), false, entry.name + " after reset");
  }

  // Address bits 1:0 are ignored
  const RegisterEntry& id = find("ID");
  for (uint32_t low = 1; low < 4; ++low) {
    expect(id.offset + low, reset_value(id), false, "ID at byte offset " + std::to_string(low));
  }
}

void RegisterCheck::check_read_only() {
  for (const RegisterEntry& entry : registers_) {
    if (entry.access != "RO" && entry.access != "RO/WC") continue;
    write(entry.offset, ~0u);
    expect(entry.offset, reset_value(entry), false, entry.name + " after a write of all ones");
  }
}

// Every byte lane alone, on top of a pattern, then cleared again. RING_SIZE,
// RING_TAIL and RING_CTRL follow the ring rules and are left to check_ring.
void RegisterCheck::check_read_write() {
  for (const RegisterEntry& entry : registers_) {
    if (entry.access != "RW") continue;
    if (entry.name == "RING_SIZE" || entry.name == "RING_TAIL" || entry.name == "RING_CTRL") continue;
    const uint32_t mask = entry.mask();
    const std::string& name = entry.name;
    write(entry.offset, ~0u);
    expect(entry.offset, mask, false, name + " after a write of all ones");
    write(entry.offset, 0);
    expect(entry.offset, 0, false, name + " after a write of zero");
    write(entry.offset, kPattern);
    uint32_t value = kPattern & mask;
    expect(entry.offset, value, false, name + " after a write of " + hex(kPattern));
    for (int lane = 0; lane < 4; ++lane) {
      write(entry.offset, ~0u, 1u << lane);
      value |= (0xFFu << (8 * lane)) & mask;
      expect(entry.offset, value, false, name + " after a write of all ones to byte " + std::to_string(lane));
    }
    write(entry.offset, 0);
    expect(entry.offset, 0, false, name + " cleared");
  }
  check_ring();
}

// The ring rules from reset, with RING_HEAD at 0 and RING_STATUS.IDLE at 1
// throughout, because no descriptor is ever handed over. A refused write ends
// with PSLVERR and leaves the register as it was. The tail can only move
// forward, and with the head at 0 only a restart brings it back to 0.
void RegisterCheck::check_ring() {
  const uint32_t base = find("RING_BASE_LO").offset;
  const uint32_t size = find("RING_SIZE").offset;
  const uint32_t tail = find("RING_TAIL").offset;
  const uint32_t head = find("RING_HEAD").offset;
  const uint32_t control = find("RING_CTRL").offset;
  const uint32_t ring_status = find("RING_STATUS").offset;
  const uint32_t status = find("STATUS").offset;
  const uint32_t size_mask = find("RING_SIZE").mask();
  const uint32_t enable = field("RING_CTRL", "ENABLE", 1);
  const uint32_t restart = field("RING_CTRL", "RESTART", 1);
  const uint32_t idle = field("RING_STATUS", "IDLE", 1);
  const uint32_t refused_bit = field("STATUS", "RING_REFUSED", 1);
  auto refused = [this](uint32_t address, uint32_t data, uint32_t strobe, uint32_t after, const std::string& what) {
    write(address, data, strobe, true);
    expect(address, after, false, what);
  };
  auto accepted = [this](uint32_t address, uint32_t data, uint32_t strobe, uint32_t after, const std::string& what) {
    write(address, data, strobe);
    expect(address, after, false, what);
  };
  auto clear_status = [this, status, refused_bit](const std::string& what) {
    expect(status, refused_bit, false, "STATUS after " + what);
    write(status, refused_bit);
    expect(status, 0, false, "STATUS after clearing RING_REFUSED");
  };

  // Size 0 from reset. A restart is taken with any size.
  accepted(control, restart, 0xF, 0, "RING_CTRL after RESTART with a size of 0");
  expect(status, 0, false, "STATUS after RESTART with a size of 0");
  refused(control, enable, 0xF, 0, "RING_CTRL after setting ENABLE with a size of 0");
  refused(tail, 0, 0xF, 0, "RING_TAIL after a write with a size of 0");
  refused(size, 1, 0xF, 0, "RING_SIZE after a write of 1");
  refused(size, ~0u, 0x1, 0, "RING_SIZE after a write to byte 0 alone");
  refused(size, ~0u, 0xE, 0, "RING_SIZE after a write without byte 0");
  clear_status("refused writes with a size of 0");

  // Size, then the tail, with the ring disabled and empty
  accepted(size, ~0u, 0xF, size_mask, "RING_SIZE after a write of all ones");
  accepted(size, kPattern, 0x3, kPattern & size_mask, "RING_SIZE after a write of " + hex(kPattern));
  accepted(size, 2, 0xF, 2, "RING_SIZE after a write of 2");
  refused(size, 0, 0xF, 2, "RING_SIZE after a write of 0");
  refused(tail, 2, 0xF, 0, "RING_TAIL after a write of the size");
  refused(tail, 1, 0x1, 0, "RING_TAIL after a write to byte 0 alone");
  accepted(tail, 0, 0xF, 0, "RING_TAIL after a write of 0");
  clear_status("refused size and tail writes");

  // Enabled with nothing handed over. A write of all ones sets RESTART, so
  // it is refused whether it sets ENABLE or finds it set.
  refused(control, ~0u, 0xF, 0, "RING_CTRL after a write of all ones while disabled");
  accepted(control, enable, 0xF, enable, "RING_CTRL after setting ENABLE");
  refused(control, ~0u, 0xF, enable, "RING_CTRL after a write of all ones while enabled");
  refused(control, restart, 0xF, enable, "RING_CTRL after RESTART clearing ENABLE while enabled");
  expect(ring_status, idle, false, "RING_STATUS while enabled with nothing to fetch");
  accepted(control, ~0u, 0xE, enable, "RING_CTRL after a write of all ones without byte 0");
  refused(size, 4, 0xF, 2, "RING_SIZE after a write while enabled");
  refused(base, 0x40, 0xF, 0, "RING_BASE_LO after a write while enabled");
  accepted(control, 0, 0x0, enable, "RING_CTRL after a write without strobes");
  for (int lane = 1; lane < 4; ++lane) {
    accepted(control, 0, 1u << lane, enable, "RING_CTRL after a write of zero to byte " + std::to_string(lane));
  }
  accepted(control, 0, 0x1, 0, "RING_CTRL after a write of zero to byte 0");
  accepted(control, kPattern, 0xF, kPattern & enable, "RING_CTRL after a write of " + hex(kPattern));
  accepted(control, 0, 0xF, 0, "RING_CTRL cleared");
  clear_status("refused writes while enabled");

  // A tail that moves back is refused
  accepted(tail, 1, 0x3, 1, "RING_TAIL after a write of 1");
  refused(tail, 0, 0xF, 1, "RING_TAIL after a write of 0 behind it");

  // RESTART on the idle, disabled ring returns the tail to 0 and keeps the
  // base, the size and STATUS
  accepted(base, 0x40, 0xF, 0x40, "RING_BASE_LO after a write of 0x40");
  accepted(control, restart, 0xF, 0, "RING_CTRL after RESTART");
  expect(tail, 0, false, "RING_TAIL after RESTART");
  expect(head, 0, false, "RING_HEAD after RESTART");
  expect(size, 2, false, "RING_SIZE after RESTART");
  expect(base, 0x40, false, "RING_BASE_LO after RESTART");
  expect(ring_status, idle, false, "RING_STATUS after RESTART");
  clear_status("a tail moved back and a restart");
  accepted(tail, 0, 0xF, 0, "RING_TAIL after a write of 0 after RESTART");

  // Setting ENABLE with RESTART is refused, and PSTRB[0] clear requests no
  // restart. RESTART lies in byte 0, so PSTRB 0x1 is enough for it.
  accepted(tail, 1, 0x3, 1, "RING_TAIL after a write of 1");
  refused(control, restart | enable, 0xF, 0, "RING_CTRL after RESTART setting ENABLE");
  expect(tail, 1, false, "RING_TAIL after a refused RESTART");
  clear_status("RESTART setting ENABLE");
  accepted(control, restart, 0x2, 0, "RING_CTRL after RESTART without PSTRB[0]");
  expect(tail, 1, false, "RING_TAIL after RESTART without PSTRB[0]");
  accepted(control, restart, 0x1, 0, "RING_CTRL after RESTART with PSTRB 0x1");
  expect(tail, 0, false, "RING_TAIL after RESTART with PSTRB 0x1");
  accepted(base, 0, 0xF, 0, "RING_BASE_LO cleared");
  expect(status, 0, false, "STATUS after the accepted restarts");
}

// Every word offset outside the map, then the status bit it sets and its
// write-one-to-clear behaviour by byte lane
void RegisterCheck::check_unmapped() {
  std::set<uint32_t> mapped;
  for (const RegisterEntry& entry : registers_) mapped.insert(entry.offset);
  const RegisterEntry& status = find("STATUS");
  const RegisterEntry& enable = find("IRQ_ENABLE");
  const uint32_t apb_error = field("STATUS", "APB_ERROR", 1);
  uint32_t first = kAddressSpace;

  for (uint32_t offset = 0; offset < kAddressSpace; offset += 4) {
    if (mapped.count(offset)) continue;
    expect(offset, 0, true, "unmapped offset");
    ++unmapped_;
    if (first < kAddressSpace) continue;
    first = offset;
    expect(status.offset, apb_error, false, "STATUS after the first unmapped read");
    write(status.offset, apb_error);
    expect(status.offset, 0, false, "STATUS after clearing APB_ERROR");
  }
  if (first == kAddressSpace) return;
  write(first, ~0u, 0xF, true);
  expect(status.offset, apb_error, false, "STATUS after every unmapped read and an unmapped write");

  // A zero, or a one in a byte without its strobe, leaves the bit set
  write(status.offset, 0);
  const int lane = __builtin_ctz(apb_error) / 8;
  write(status.offset, ~0u, 0xF & ~(1u << lane));
  expect(status.offset, apb_error, false, "STATUS after writes that do not clear APB_ERROR");
  expect_irq(false, "with APB_ERROR set and IRQ_ENABLE clear");
  write(enable.offset, apb_error);
  expect_irq(true, "after APB_ERROR was enabled");
  write(status.offset, apb_error);
  expect(status.offset, 0, false, "STATUS after clearing APB_ERROR");
  expect_irq(false, "after APB_ERROR was cleared");
  write(enable.offset, 0);
}

// A write to JOB_PUSH is ignored. A read refuses the empty staged job, and
// in the inline build accepts a valid one. The lookaside build refuses
// every push.
void RegisterCheck::check_push() {
  const RegisterEntry& push = find("JOB_PUSH");
  const RegisterEntry& queue = find("QUEUE");
  const RegisterEntry& cause = find("PUSH_CAUSE");
  const RegisterEntry& status = find("STATUS");
  const RegisterEntry& refused = find("CNT_REFUSED");
  const bool inline_build = variant_ == "inline";
  const uint32_t refused_bit = field("STATUS", "PUSH_REFUSED", 1);

  write(push.offset, ~0u);
  expect(queue.offset, 0, false, "QUEUE after a write of JOB_PUSH");

  const uint32_t empty_cause = inline_build ? causes_.at("N_RX") : causes_.at("NO_QUEUE");
  expect(push.offset, field("JOB_PUSH", "CAUSE", empty_cause), true, "JOB_PUSH of the reset staging registers");
  expect(cause.offset, field("PUSH_CAUSE", "CAUSE", empty_cause), false, "PUSH_CAUSE after a refused push");
  expect(status.offset, refused_bit, false, "STATUS after a refused push");
  expect(refused.offset, 1, false, "CNT_REFUSED after a refused push");
  write(refused.offset, 0);
  expect(refused.offset, 0, false, "CNT_REFUSED after a write");
  write(status.offset, refused_bit);
  expect(status.offset, 0, false, "STATUS after clearing PUSH_REFUSED");

  // One valid job, placed by the fields of the table
  write(find("JOB_DIM").offset, field("JOB_DIM", "N_RX", 1) | field("JOB_DIM", "N_LAYERS", 1) |
                                    field("JOB_DIM", "GROUP_SIZE", 1));
  write(find("JOB_SEARCH").offset, field("JOB_SEARCH", "K", 1) | field("JOB_SEARCH", "SEGMENTS", 1));
  write(find("JOB_ALPHA").offset, field("JOB_ALPHA", "ALPHA", 1));
  write(find("JOB_N0").offset, field("JOB_N0", "N0", 1));
  if (!inline_build) {
    const uint32_t no_queue = causes_.at("NO_QUEUE");
    expect(push.offset, field("JOB_PUSH", "CAUSE", no_queue), true, "JOB_PUSH of a valid job");
    expect(refused.offset, 1, false, "CNT_REFUSED after a refused valid job");
    expect(queue.offset, 0, false, "QUEUE after a refused valid job");
    return;
  }
  for (uint32_t seq = 0; seq < 2; ++seq) {
    expect(push.offset, field("JOB_PUSH", "ACCEPTED", 1) | field("JOB_PUSH", "SEQ", seq), false,
           "JOB_PUSH of a valid job");
    expect(queue.offset, field("QUEUE", "LEVEL", seq + 1) | field("QUEUE", "NEXT_SEQ", seq + 1), false,
           "QUEUE after an accepted push");
  }
  expect(cause.offset, field("PUSH_CAUSE", "CAUSE", empty_cause), false, "PUSH_CAUSE after accepted pushes");
  expect(status.offset, 0, false, "STATUS after accepted pushes");
}

}  // namespace top
