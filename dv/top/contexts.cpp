#include "contexts.h"

#include <cstdio>
#include <fstream>
#include <sstream>

namespace top {

namespace {

constexpr int kRequesters = 5;  // four stages, then the LLR unit
constexpr int kReqW = 5;         // pra_ctx_req_t: slot, depth

// pra_ctx_rsp_t and pra_vec_t field positions
constexpr int kRowLow = 2;
constexpr int kBiasLow = 386;
constexpr int kScaleExpLow = 578;
constexpr int kScaleMantLow = 586;
constexpr int kRadiusLow = 626;
constexpr int kStepLow = 602;
constexpr int kPermLow = 650;
constexpr int kRankLow = 674;
constexpr int kExpLow = 675;
constexpr int kSeqLow = 792;
constexpr int kVecZLow = 19;
constexpr int kVecReLow = 5;
constexpr int kVecSeqLow = 1;

int64_t signed_field(const uint32_t* words, int low, int width) {
  const uint64_t raw = field(words, low, width);
  const uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((raw ^ sign) - sign);
}

pra::CplxFx complex_at(const uint32_t* words, int low) {
  return {signed_field(words, low, 24), signed_field(words, low + 24, 24)};
}

std::string pair(int64_t re, int64_t im) {
  return "[" + std::to_string(re) + "," + std::to_string(im) + "]";
}

}  // namespace

void ContextDump::start_group(int seq, int plan) { plan_of_seq_[seq] = plan; }

void ContextDump::clear() {
  plan_of_seq_.clear();
  for (auto& engine : granted_) {
    for (auto& requester : engine) requester.clear();
  }
}

void ContextDump::observe(const std::array<EnginePorts, kMaxEngines>& ports, int engines) {
  for (int engine = 0; engine < engines; ++engine) {
    const EnginePorts& port = ports[engine];

    // RESPONSES
    for (int requester = 0; requester < kRequesters; ++requester) {
      if (!((port.rsp_valid >> requester) & 1)) continue;
      auto& queue = granted_[engine][requester];
      if (queue.empty()) continue;
      const Granted grant = queue.front();
      queue.erase(queue.begin());

      const uint32_t* words = port.rsp.data();
      const int seq = static_cast<int>(field(words, kSeqLow, 4));
      const auto plan = plan_of_seq_.find(seq);
      if (plan == plan_of_seq_.end()) continue;
      Seen& seen = seen_[plan->second];
      seen.grp_seen = true;
      seen.exp = static_cast<int>(signed_field(words, kExpLow, 6));
      seen.rank_deficient = field(words, kRankLow, 1);
      seen.radius = static_cast<uint32_t>(field(words, kRadiusLow, 24));
      seen.seg_step = static_cast<uint32_t>(field(words, kStepLow, 24));
      seen.scale_exp = static_cast<int>(signed_field(words, kScaleExpLow, 8));
      seen.scale_mant = static_cast<int>(field(words, kScaleMantLow, 16));
      for (int depth = 0; depth < pra::kMaxLayers; ++depth) {
        seen.perm[depth] = static_cast<int>(field(words, kPermLow + 3 * depth, 3));
        seen.bias[depth] = static_cast<uint32_t>(field(words, kBiasLow + 24 * depth, 24));
      }
      if (requester < kRequesters - 1) {
        for (int column = 0; column <= grant.depth; ++column) {
          seen.l[grant.depth][column] = complex_at(words, kRowLow + 48 * column);
        }
        seen.row_seen[grant.depth] = true;
      }
    }

    // GRANTS, answered two cycles later
    for (int requester = 0; requester < kRequesters; ++requester) {
      if (((port.req_valid & port.req_ready) >> requester) & 1) {
        const uint32_t request = (port.req >> (kReqW * requester)) & ((1u << kReqW) - 1);
        granted_[engine][requester].push_back({static_cast<int>(request >> 3), static_cast<int>(request & 7)});
      }
    }

    // VECTORS
    if (port.vec_taken) {
      const uint32_t* words = port.vec.data();
      const auto plan = plan_of_seq_.find(static_cast<int>(field(words, kVecSeqLow, 4)));
      if (plan == plan_of_seq_.end()) continue;
      auto& z = seen_[plan->second].z[static_cast<int>(field(words, kVecReLow, 4))];
      for (int depth = 0; depth < pra::kMaxLayers; ++depth) z[depth] = complex_at(words, kVecZLow + 48 * depth);
    }
  }
}

int ContextDump::write(const std::string& path, const std::vector<GroupPlan>& plans,
                       std::vector<std::string>& problems) const {
  std::ofstream out(path);
  if (!out) {
    problems.push_back("cannot write " + path);
    return 0;
  }
  int written = 0;
  for (const auto& [index, seen] : seen_) {
    const GroupPlan& plan = plans[index];
    const pra::Job& job = plan.job;
    const int layers = job.n_layers;
    bool complete = seen.grp_seen && static_cast<int>(seen.z.size()) == plan.re_count;
    for (int depth = 0; depth < layers; ++depth) complete = complete && seen.row_seen[depth];
    if (!complete) {
      problems.push_back("group " + std::to_string(index) + ": context or vectors not fully seen at the engines");
      continue;
    }

    std::ostringstream line;
    line << "{\"name\":\"group " << index << "\",\"expect_rank\":" << (plan.rank_case ? "true" : "null");
    line << ",\"job\":{\"n_rx\":" << job.n_rx << ",\"n_layers\":" << layers << ",\"n0\":" << job.n0
         << ",\"mmse\":" << job.mmse << ",\"downlink\":0,\"alpha\":" << job.alpha << ",\"k\":" << job.k
         << ",\"segments\":" << job.segments << ",\"gain\":" << job.gain << ",\"group_size\":" << job.group_size
         << ",\"qam\":[";
    for (int layer = 0; layer < layers; ++layer) line << (layer ? "," : "") << static_cast<int>(job.qam[layer]);
    line << "]},\"h\":[";
    for (int layer = 0; layer < layers; ++layer) {
      line << (layer ? "," : "") << "[";
      for (int antenna = 0; antenna < job.n_rx; ++antenna) {
        line << (antenna ? "," : "") << pair(plan.h[layer][antenna].re, plan.h[layer][antenna].im);
      }
      line << "]";
    }
    line << "],\"y\":[";
    for (int re = 0; re < plan.re_count; ++re) {
      line << (re ? "," : "") << "[";
      for (int antenna = 0; antenna < job.n_rx; ++antenna) {
        line << (antenna ? "," : "") << pair(plan.y[re][antenna].re, plan.y[re][antenna].im);
      }
      line << "]";
    }
    line << "],\"ctx\":{\"exp\":" << seen.exp << ",\"rank_deficient\":" << seen.rank_deficient
         << ",\"radius\":" << seen.radius << ",\"seg_step\":" << seen.seg_step << ",\"re_count\":" << plan.re_count
         << ",\"scale_mant\":" << seen.scale_mant << ",\"scale_exp\":" << seen.scale_exp << ",\"perm\":[";
    for (int depth = 0; depth < layers; ++depth) line << (depth ? "," : "") << seen.perm[depth];
    line << "],\"bias\":[";
    for (int depth = 0; depth < layers; ++depth) line << (depth ? "," : "") << seen.bias[depth];
    line << "],\"l\":[";
    for (int depth = 0; depth < layers; ++depth) {
      line << (depth ? "," : "") << "[";
      for (int column = 0; column < layers; ++column) {
        const pra::CplxFx value = column <= depth ? seen.l[depth][column] : pra::CplxFx{};
        line << (column ? "," : "") << pair(value.re, value.im);
      }
      line << "]";
    }
    line << "],\"z\":[";
    bool first = true;
    for (const auto& [re, z] : seen.z) {
      line << (first ? "" : ",") << "[";
      first = false;
      for (int depth = 0; depth < layers; ++depth) line << (depth ? "," : "") << pair(z[depth].re, z[depth].im);
      line << "]";
    }
    line << "]}}\n";
    out << line.str();
    ++written;
  }
  return written;
}

}  // namespace top
