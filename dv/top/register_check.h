#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <optional>
#include <string>
#include <vector>

#include "apb.h"

namespace top {

struct RegisterField {
  std::string name;
  int lsb = 0;
  int width = 0;
};

struct RegisterEntry {
  uint32_t offset = 0;
  std::string name;
  std::string access;  // RO, RW, RC, W1C or RO/WC
  std::string reset;   // hex value, input or build
  std::vector<RegisterField> fields;

  uint32_t mask() const;
};

// Checks every register of the registers note through APB, from the table
// that dv/py/regmap.py writes. It runs from reset with no traffic.
class RegisterCheck {
 public:
  RegisterCheck(ApbMaster& apb, std::function<void(const std::string&)> fail, std::function<bool()> irq);

  // Makes every access, with step() taking one cycle of the bench and
  // returning false once the bench has stopped. A line of the table that
  // cannot be read fails the check before any access.
  void run(const std::string& path, const std::string& variant, const std::function<bool()>& step);

  // BUILD value of a build that the table does not list, such as the reduced one
  void expect_build(uint32_t value) { build_override_ = value; }

 private:
  bool load(const std::string& path, const std::string& variant);
  void queue();
  const RegisterEntry& find(const std::string& name) const;
  uint32_t field(const std::string& name, const std::string& field_name, uint32_t value) const;
  uint32_t reset_value(const RegisterEntry& entry) const;

  void expect(uint32_t address, uint32_t value, bool error, const std::string& what);
  void write(uint32_t address, uint32_t data, uint32_t strobe = 0xF, bool error = false);
  void expect_irq(bool high, const std::string& what);

  void check_resets();
  void check_read_only();
  void check_read_write();
  void check_ring();
  void check_unmapped();
  void check_push();

  ApbMaster& apb_;
  std::function<void(const std::string&)> fail_;
  std::function<bool()> irq_;
  std::string variant_;
  std::vector<RegisterEntry> registers_;
  std::map<std::string, uint32_t> build_;
  std::optional<uint32_t> build_override_;
  std::map<std::string, uint32_t> causes_;
  long accesses_ = 0;
  long unmapped_ = 0;
};

}  // namespace top
