#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "dut.h"
#include "stimulus.h"

namespace top {

// Context rows and whitened vectors as the engines receive them, kept per
// group and written as JSON lines for the NumPy factor check
class ContextDump {
 public:
  struct Seen {
    int exp = 0;
    bool rank_deficient = false;
    std::array<int, pra::kMaxLayers> perm{};
    uint32_t radius = 0;
    uint32_t seg_step = 0;
    std::array<uint32_t, pra::kMaxLayers> bias{};
    int scale_mant = 0;
    int scale_exp = 0;
    std::array<std::array<pra::CplxFx, pra::kMaxLayers>, pra::kMaxLayers> l{};
    std::array<bool, pra::kMaxLayers> row_seen{};
    std::map<int, std::array<pra::CplxFx, pra::kMaxLayers>> z;  // by RE
    bool grp_seen = false;
  };

  void start_group(int seq, int plan);  // a start marker taken
  void observe(const std::array<EnginePorts, kMaxEngines>& ports, int engines);
  void clear();

  // Returns the number of groups written
  int write(const std::string& path, const std::vector<GroupPlan>& plans, std::vector<std::string>& problems) const;

 private:
  struct Granted {
    int slot = 0;
    int depth = 0;
  };

  std::map<int, int> plan_of_seq_;
  std::map<int, Seen> seen_;  // by plan
  std::array<std::array<std::vector<Granted>, 5>, kMaxEngines> granted_{};
};

}  // namespace top
