#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "../../coverage/coverage_write.h"
#include "../pra_chol/tb_util.h"
#include "Vtb_pra_group.h"
#include "verilated.h"

namespace {

constexpr int kEngines = 4;
constexpr int kRequesters = 20;
constexpr int kLanes = 32;
constexpr int kLW = 24;
constexpr int kMW = 32;
constexpr int kZW = 24;
constexpr int kMetricW = 24;
constexpr long kWatchdog = 20000;

enum Kind { kChannel = 0, kSample = 1, kClose = 3 };

struct Beat {
  Kind kind = kChannel;
  int col = 0;
  int re = 0;
  int block = 0;
  bool drop = false;
  int re_count = 0;
  std::vector<uint32_t> data;  // 32 lanes, I low, Q high
};

struct Group {
  std::string name;
  pra::Job job;
  pra::ChannelCols h;
  pra::Samples y;           // every RE of the job
  int re_count = 0;         // complete REs at the close beat
  bool drop = false;        // cut in the channel part
  int expect_rank = -1;
  int first_layer = -1;     // layer that must be at depth 0
  int checked_layer = -1;   // layer whose own L and A rows are checked
  int pause_at = -1;        // whiten close beat held back for pause_cycles
  int pause_cycles = 0;
  std::vector<uint32_t> job_bits;
  pra::GroupResult expected;
  std::vector<Beat> gram_beats;
  std::vector<Beat> whiten_beats;

  // Progress in the chain
  int slot = -1;
  int vectors_seen = 0;
  int reads_owed = 0;
  std::vector<uint32_t> fact_dump;
  std::string ctx_json;
  std::vector<pra::CplxFx> z_seen;
};

struct Release {
  long due = 0;
  int group = 0;
  int engine = 0;
};

struct Read {
  int group = 0;
  int depth = 0;
  int slot = 0;
  long granted = -1;
};

std::string json_matrix(const std::vector<std::vector<std::pair<int64_t, int64_t>>>& values) {
  std::ostringstream out;
  out << "[";
  for (size_t i = 0; i < values.size(); ++i) {
    out << (i ? "," : "") << "[";
    for (size_t j = 0; j < values[i].size(); ++j) {
      out << (j ? "," : "") << "[" << values[i][j].first << "," << values[i][j].second << "]";
    }
    out << "]";
  }
  out << "]";
  return out.str();
}

class Chain {
 public:
  Chain(VerilatedContext* context, uint64_t seed) : context_(context), top_(new Vtb_pra_group(context)), rng_(seed) {}

  void fail(const std::string& text) {
    auto describe = [&](const char* label, const std::deque<int>& queue) {
      if (queue.empty()) return;
      const Group& group = groups_[queue.front()];
      std::printf("tb_pra_group: %s: group '%s' (n_layers %d, n_rx %d, group_size %d, re_count %d, drop %d, mmse %d)\n",
                  label, group.name.c_str(), group.job.n_layers, group.job.n_rx, group.job.group_size, group.re_count,
                  group.drop, group.job.mmse);
    };
    describe("gram input at", gram_queue_);
    describe("whiten input at", whiten_queue_);
    describe("next factorization owed", facts_owed_);
    std::printf("tb_pra_group: FAIL at cycle %ld: %s\n", cycle_, text.c_str());
    top_->final();
    std::exit(1);
  }

  void open_dump(const std::string& path) { dump_.open(path); }

  // GROUPS
  void add(Group group) {
    group.job.seq = static_cast<uint8_t>(next_seq_++ & 15);
    group.job_bits = pack_job(group.job);
    if (!group.drop) {
      pra::Samples complete(group.y.begin(), group.y.begin() + group.re_count);
      group.expected = pra::group_model(group.job, group.h, complete);
    }
    build_beats(group);
    if (group.pause_cycles > 0) group.pause_at = static_cast<int>(group.whiten_beats.size()) - 1;
    const int index = static_cast<int>(groups_.size());
    groups_.push_back(std::move(group));
    gram_queue_.push_back(index);
    whiten_queue_.push_back(index);
    if (!groups_[index].drop) {
      facts_owed_.push_back(index);
      for (int re = 0; re < groups_[index].re_count; ++re) vectors_owed_.push_back({index, re});
    }
  }

  std::vector<uint32_t> pack_job(const pra::Job& job) {
    top_->pack_seq_i = job.seq;
    top_->pack_downlink_i = job.downlink;
    top_->pack_n_rx_i = job.n_rx;
    top_->pack_n_layers_i = job.n_layers;
    uint32_t qam = 0;
    for (int layer = 0; layer < pra::kMaxLayers; ++layer) qam |= static_cast<uint32_t>(job.qam[layer]) << (2 * layer);
    top_->pack_qam_i = qam;
    top_->pack_k_i = job.k;
    top_->pack_segments_i = job.segments;
    top_->pack_alpha_i = job.alpha;
    top_->pack_n0_i = job.n0;
    top_->pack_gain_i = job.gain;
    top_->pack_group_size_i = job.group_size;
    top_->pack_mmse_i = job.mmse;
    top_->pack_fill_i = job.fill == pra::Fill::kWorst;
    top_->eval();
    return std::vector<uint32_t>(&top_->pack_job_o[0], &top_->pack_job_o[0] + 4);
  }

  std::vector<uint32_t> lanes(const std::vector<pra::Cplx16>& values, int block, int n_rx) {
    std::vector<uint32_t> data(kLanes);
    for (int lane = 0; lane < kLanes; ++lane) {
      const int ant = block * kLanes + lane;
      if (ant < n_rx) {
        data[lane] = static_cast<uint16_t>(values[ant].re) | (static_cast<uint32_t>(static_cast<uint16_t>(values[ant].im)) << 16);
      } else {
        data[lane] = static_cast<uint32_t>(rng_.engine());  // must be ignored
      }
    }
    return data;
  }

  void build_beats(Group& group) {
    const int n_rx = group.job.n_rx;
    const int blocks = n_rx > kLanes ? 2 : 1;
    std::vector<Beat> channel;
    for (int col = 0; col < group.job.n_layers; ++col) {
      for (int block = 0; block < blocks; ++block) {
        Beat beat;
        beat.kind = kChannel;
        beat.col = col;
        beat.block = block;
        beat.data = lanes(group.h[col], block, n_rx);
        channel.push_back(beat);
      }
    }
    Beat close;
    close.kind = kClose;
    close.data.assign(kLanes, 0);
    if (group.drop) {
      const int sent = rng_.range(0, static_cast<int>(channel.size()) - 1);
      channel.resize(sent);
      close.drop = true;
      group.gram_beats = channel;
      group.gram_beats.push_back(close);
      group.whiten_beats = group.gram_beats;
      return;
    }
    group.gram_beats = channel;
    group.gram_beats.push_back(close);
    group.whiten_beats = channel;
    const int partial = group.re_count < group.job.group_size ? rng_.range(0, blocks - 1) : 0;
    for (int re = 0; re < group.re_count || (re == group.re_count && partial > 0 && re < group.job.group_size); ++re) {
      for (int block = 0; block < blocks; ++block) {
        if (re == group.re_count && block >= partial) break;
        Beat beat;
        beat.kind = kSample;
        beat.re = re;
        beat.block = block;
        beat.data = lanes(group.y[re], block, n_rx);
        group.whiten_beats.push_back(beat);
      }
    }
    close.re_count = group.re_count;
    group.whiten_beats.push_back(close);
  }

  // DRIVERS
  struct Port {
    std::deque<int>* queue;
    size_t position = 0;
    bool offering = false;
  };

  void drive_beat(bool gram, const Port& port) {
    const bool valid = port.offering;
    const Beat* beat = nullptr;
    const Group* group = nullptr;
    if (valid) {
      group = &groups_[port.queue->front()];
      beat = &(gram ? group->gram_beats : group->whiten_beats)[port.position];
    }
    if (gram) {
      top_->gram_valid_i = valid;
      if (!valid) return;
      for (int w = 0; w < 4; ++w) top_->gram_job_i[w] = group->job_bits[w];
      top_->gram_kind_i = beat->kind;
      top_->gram_col_i = beat->col;
      top_->gram_re_i = beat->re;
      top_->gram_block_i = beat->block;
      top_->gram_drop_i = beat->drop;
      top_->gram_re_count_i = beat->re_count;
      for (int w = 0; w < kLanes; ++w) top_->gram_data_i[w] = beat->data[w];
    } else {
      top_->whiten_valid_i = valid;
      if (!valid) return;
      for (int w = 0; w < 4; ++w) top_->whiten_job_i[w] = group->job_bits[w];
      top_->whiten_kind_i = beat->kind;
      top_->whiten_col_i = beat->col;
      top_->whiten_re_i = beat->re;
      top_->whiten_block_i = beat->block;
      top_->whiten_drop_i = beat->drop;
      top_->whiten_re_count_i = beat->re_count;
      for (int w = 0; w < kLanes; ++w) top_->whiten_data_i[w] = beat->data[w];
    }
  }

  void advance(bool gram, Port& port) {
    const Group& group = groups_[port.queue->front()];
    const size_t count = (gram ? group.gram_beats : group.whiten_beats).size();
    if (++port.position == count) {
      port.queue->pop_front();
      port.position = 0;
    }
    port.offering = false;
  }

  void maybe_offer(Port& port) {
    if (&port == &whiten_port_ && !port.queue->empty()) {
      Group& group = groups_[port.queue->front()];
      if (static_cast<int>(port.position) == group.pause_at && group.pause_cycles > 0) {
        --group.pause_cycles;
        progress_ = cycle_;
        return;
      }
    }
    if (!port.offering && !port.queue->empty() && top_->rst_ni && !rng_.chance(beat_gap_)) port.offering = true;
  }

  // ONE CYCLE
  void step() {
    drive_beat(true, gram_port_);
    drive_beat(false, whiten_port_);
    uint32_t vec_ready = 0, rob_free = 0;
    for (int e = 0; e < kEngines; ++e) {
      if (!rng_.chance(engine_stall_)) vec_ready |= 1u << e;
      if (!rng_.chance(engine_stall_ / 2)) rob_free |= 1u << e;
      tags_[e] = rng_.range(0, 15);
    }
    top_->vec_ready_i = vec_ready;
    top_->rob_free_i = rob_free;
    uint32_t tag_word = 0;
    for (int e = 0; e < kEngines; ++e) tag_word |= tags_[e] << (4 * e);
    top_->rob_tag_i = tag_word;
    drive_releases();
    drive_reads();
    top_->clk_i = 0;
    top_->eval();

    const bool gram_fire = top_->gram_valid_i && top_->gram_ready_o;
    const bool whiten_fire = top_->whiten_valid_i && top_->whiten_ready_o;
    const bool fact_fire = top_->fact_valid_o && top_->fact_ready_o;
    if (!top_->rst_ni || first_after_reset_) {
      if (top_->gram_ready_o || top_->whiten_ready_o || top_->fact_ready_o || top_->vec_valid_o || top_->ctx_req_ready_o) {
        fail(std::string("a port is ready in reset or in the first cycle after it (gram ready ") +
             std::to_string(top_->gram_ready_o) + ", whiten ready " +
             std::to_string(top_->whiten_ready_o) + ", fact_ready " + std::to_string(top_->fact_ready_o) + ", vec_valid " +
             std::to_string(top_->vec_valid_o) + ", ctx_req_ready " + std::to_string(top_->ctx_req_ready_o) + ")");
      }
    }
    if (top_->rst_ni) {
      if (fact_fire) check_fact();
      check_vectors();
      check_reads();
      if (top_->event_rank_o) ++rank_events_;
    }
    commit_releases();

    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    if (context_->gotFinish()) fail("simulation stopped by an assertion");
    ++cycle_;
    first_after_reset_ = false;

    if (gram_fire) advance(true, gram_port_);
    if (whiten_fire) advance(false, whiten_port_);
    if (gram_fire || whiten_fire || fact_fire) progress_ = cycle_;
    maybe_offer(gram_port_);
    maybe_offer(whiten_port_);
    if (cycle_ - progress_ > kWatchdog) {
      fail("watchdog: no progress for " + std::to_string(kWatchdog) + " cycles, " + std::to_string(vectors_owed_.size()) +
           " vectors owed");
    }
  }

  // FACTORIZATION
  void check_fact() {
    if (facts_owed_.empty()) fail("factorization with no group owed");
    const int index = facts_owed_.front();
    facts_owed_.pop_front();
    Group& group = groups_[index];
    const pra::Context& ctx = group.expected.ctx;
    auto mismatch = [&](const std::string& field, int64_t expected, int64_t seen) {
      fail("group '" + group.name + "' factorization " + field + ": expected " + std::to_string(expected) + " seen " +
           std::to_string(seen));
    };
    const std::vector<uint32_t> job_seen(&top_->fact_job_o[0], &top_->fact_job_o[0] + 4);
    if (job_seen != group.job_bits) fail("group '" + group.name + "' factorization carries another job");
    const int exp_raw = top_->fact_exp_o & 63;
    const int exp = exp_raw >= 32 ? exp_raw - 64 : exp_raw;
    if (exp != ctx.exp) mismatch("exp", ctx.exp, exp);
    if (top_->fact_rank_o != ctx.rank_deficient) mismatch("rank_deficient", ctx.rank_deficient, top_->fact_rank_o);
    flagged_facts_ += top_->fact_rank_o;
    if (group.first_layer >= 0 && static_cast<int>(top_->fact_perm_o & 7) != group.first_layer) {
      mismatch("perm[0] (V-BLAST order)", group.first_layer, top_->fact_perm_o & 7);
    }
    if (group.expect_rank >= 0 && top_->fact_rank_o != group.expect_rank) mismatch("rank flag (directed)", group.expect_rank, top_->fact_rank_o);
    for (int t = 0; t < pra::kMaxLayers; ++t) {
      const int seen = (top_->fact_perm_o >> (3 * t)) & 7;
      if (seen != ctx.perm[t]) mismatch("perm[" + std::to_string(t) + "]", ctx.perm[t], seen);
    }
    if (top_->fact_radius_o != ctx.radius) mismatch("radius", ctx.radius, top_->fact_radius_o);
    if (top_->fact_seg_step_o != ctx.seg_step) mismatch("seg_step", ctx.seg_step, top_->fact_seg_step_o);
    if (top_->fact_scale_mant_o != ctx.scale_mant) mismatch("llr_scale.mant", ctx.scale_mant, top_->fact_scale_mant_o);
    if (static_cast<int8_t>(top_->fact_scale_exp_o) != ctx.scale_exp) {
      mismatch("llr_scale.exp", ctx.scale_exp, static_cast<int8_t>(top_->fact_scale_exp_o));
    }
    for (int t = 0; t < pra::kMaxLayers; ++t) {
      const int64_t seen = static_cast<int64_t>(tb::get_bits(&top_->fact_bias_o[0], kMetricW * t, kMetricW));
      if (seen != ctx.bias[t]) mismatch("bias[" + std::to_string(t) + "]", ctx.bias[t], seen);
    }
    std::vector<std::vector<std::pair<int64_t, int64_t>>> l(8, std::vector<std::pair<int64_t, int64_t>>(8)), m = l;
    for (int s = 0; s < pra::kMaxLayers; ++s) {
      for (int t = 0; t < pra::kMaxLayers; ++t) {
        const int lsb_l = (s * 8 + t) * 2 * kLW, lsb_m = (s * 8 + t) * 2 * kMW;
        l[s][t] = {tb::get_signed(&top_->fact_l_o[0], lsb_l, kLW), tb::get_signed(&top_->fact_l_o[0], lsb_l + kLW, kLW)};
        m[s][t] = {tb::get_signed(&top_->fact_m_o[0], lsb_m, kMW), tb::get_signed(&top_->fact_m_o[0], lsb_m + kMW, kMW)};
        const std::string at = "[" + std::to_string(s) + "][" + std::to_string(t) + "]";
        if (l[s][t].first != ctx.l[s][t].re || l[s][t].second != ctx.l[s][t].im) {
          mismatch("l" + at + " (re " + std::to_string(l[s][t].first) + " im " + std::to_string(l[s][t].second) +
                       ", expected im " + std::to_string(ctx.l[s][t].im) + ") re",
                   ctx.l[s][t].re, l[s][t].first);
        }
        if (m[s][t].first != ctx.m[s][t].re || m[s][t].second != ctx.m[s][t].im) {
          mismatch("m" + at + " (im " + std::to_string(m[s][t].second) + ", expected im " + std::to_string(ctx.m[s][t].im) +
                       ") re",
                   ctx.m[s][t].re, m[s][t].first);
        }
      }
    }
    ++checks_;

    // Context as the RTL produced it, for the Python check
    std::ostringstream ctx_json;
    ctx_json << "{\"exp\":" << exp << ",\"rank_deficient\":" << int(top_->fact_rank_o) << ",\"perm\":[";
    for (int t = 0; t < 8; ++t) ctx_json << (t ? "," : "") << ((top_->fact_perm_o >> (3 * t)) & 7);
    ctx_json << "],\"radius\":" << top_->fact_radius_o << ",\"seg_step\":" << top_->fact_seg_step_o
             << ",\"scale_mant\":" << top_->fact_scale_mant_o << ",\"scale_exp\":" << int(static_cast<int8_t>(top_->fact_scale_exp_o))
             << ",\"bias\":[";
    for (int t = 0; t < 8; ++t) ctx_json << (t ? "," : "") << tb::get_bits(&top_->fact_bias_o[0], kMetricW * t, kMetricW);
    ctx_json << "],\"l\":" << json_matrix(l) << ",\"m\":" << json_matrix(m) << ",\"re_count\":" << group.re_count;
    group.ctx_json = ctx_json.str();
    if (group.re_count == 0) write_dump(group);
  }

  // VECTORS
  void check_vectors() {
    const uint32_t valid = top_->vec_valid_o;
    if (top_->rob_alloc_o != valid) fail("rob_alloc_o differs from vec_valid_o");
    if (valid == 0) return;
    if (valid & (valid - 1)) fail("more than one vector in a cycle");
    int e = 0;
    while (!((valid >> e) & 1)) ++e;
    if (!((top_->vec_ready_i >> e) & 1) || !((top_->rob_free_i >> e) & 1)) {
      fail("vector to engine " + std::to_string(e) + " without vec_ready_i and rob_free_i");
    }
    if (vectors_owed_.empty()) fail("vector with none owed");
    const auto [index, re] = vectors_owed_.front();
    vectors_owed_.pop_front();
    Group& group = groups_[index];
    const pra::Vector& expected = group.expected.vectors[re];
    const int tag = (top_->vec_tag_o >> (4 * e)) & 15;
    const int slot = (top_->vec_slot_o >> (2 * e)) & 3;
    const int re_seen = (top_->vec_re_o >> (4 * e)) & 15;
    const int seq = (top_->vec_seq_o >> (4 * e)) & 15;
    const int n_layers = (top_->vec_n_layers_o >> (4 * e)) & 15;
    const bool last = (top_->vec_last_o >> e) & 1;
    const std::string where = "group '" + group.name + "' RE " + std::to_string(re) + ": ";
    if (tag != tags_[e]) fail(where + "tag " + std::to_string(tag) + " differs from rob_tag_i " + std::to_string(tags_[e]));
    if (re_seen != re || seq != group.job.seq || n_layers != group.job.n_layers || last != expected.last) {
      fail(where + "fields re/seq/n_layers/last expected " + std::to_string(re) + "/" + std::to_string(group.job.seq) + "/" +
           std::to_string(group.job.n_layers) + "/" + std::to_string(expected.last) + " seen " + std::to_string(re_seen) +
           "/" + std::to_string(seq) + "/" + std::to_string(n_layers) + "/" + std::to_string(last));
    }
    for (int depth = 0; depth < pra::kMaxLayers; ++depth) {
      const int lsb = e * 8 * 2 * kZW + depth * 2 * kZW;
      const pra::CplxFx z{tb::get_signed(&top_->vec_z_o[0], lsb, kZW), tb::get_signed(&top_->vec_z_o[0], lsb + kZW, kZW)};
      const pra::CplxFx want = depth < group.job.n_layers ? expected.z[depth] : pra::CplxFx{};
      if (z.re != want.re || z.im != want.im) {
        fail(where + "z[" + std::to_string(depth) + "] expected (" + std::to_string(want.re) + ", " + std::to_string(want.im) +
             ") seen (" + std::to_string(z.re) + ", " + std::to_string(z.im) + ")");
      }
      if (depth < group.job.n_layers) group.z_seen.push_back(z);
    }
    ++checks_;
    progress_ = cycle_;

    // Slot ownership: a loaded group must find its slot free of references
    if (re == 0) {
      if (slot_refs_[slot] != 0) {
        fail(where + "loaded into slot " + std::to_string(slot) + ", which still holds " + std::to_string(slot_refs_[slot]) +
             " references of group '" + groups_[slot_owner_[slot]].name + "'");
      }
      group.slot = slot;
      slot_refs_[slot] = group.re_count;
      slot_owner_[slot] = index;
      for (int depth = 0; depth < group.job.n_layers; ++depth) reads_wanted_.push_back({index, depth, slot, -1});
      group.reads_owed = group.job.n_layers;
    } else if (slot != group.slot) {
      fail(where + "slot " + std::to_string(slot) + " differs from the group's slot " + std::to_string(group.slot));
    }
    group.vectors_seen++;
    releases_.push_back({cycle_ + release_delay(), index, e});
    if (group.vectors_seen == group.re_count) write_dump(group);
  }

  long release_delay() { return hold_releases_ ? 1L << 40 : rng_.range(1, late_releases_ ? 900 : 60); }

  void drive_releases() {
    uint32_t valid = 0, slots = 0;
    for (int e = 0; e < kEngines; ++e) releasing_[e] = -1;
    for (size_t i = 0; i < releases_.size(); ++i) {
      const Release& release = releases_[i];
      const Group& group = groups_[release.group];
      if (release.due > cycle_ || group.reads_owed > 0 || releasing_[release.engine] >= 0) continue;
      releasing_[release.engine] = static_cast<int>(i);
      valid |= 1u << release.engine;
      slots |= static_cast<uint32_t>(group.slot) << (2 * release.engine);
    }
    top_->ctx_release_valid_i = valid;
    top_->ctx_release_slot_i = slots;
  }

  void commit_releases() {
    if (!top_->rst_ni) return;
    std::vector<size_t> done;
    for (int e = 0; e < kEngines; ++e) {
      if (releasing_[e] < 0) continue;
      const Release& release = releases_[releasing_[e]];
      const int slot = groups_[release.group].slot;
      if (--slot_refs_[slot] < 0) fail("testbench released slot " + std::to_string(slot) + " too often");
      done.push_back(static_cast<size_t>(releasing_[e]));
    }
    std::sort(done.rbegin(), done.rend());
    for (size_t i : done) releases_.erase(releases_.begin() + static_cast<long>(i));
  }

  // CONTEXT READS
  void drive_reads() {
    uint32_t valid = 0;
    uint64_t slot_word = 0;
    uint64_t depth_word = 0;
    for (int r = 0; r < kRequesters; ++r) {
      if (requester_[r] < 0 && !reads_wanted_.empty() && rng_.chance(0.3)) {
        requester_[r] = static_cast<int>(reads_.size());
        reads_.push_back(reads_wanted_.front());
        reads_wanted_.pop_front();
      }
      if (requester_[r] >= 0 && reads_[requester_[r]].granted < 0) {
        const Read& read = reads_[requester_[r]];
        valid |= 1u << r;
        slot_word |= static_cast<uint64_t>(read.slot) << (2 * r);
        depth_word |= static_cast<uint64_t>(read.depth) << (3 * r);
      }
    }
    top_->ctx_req_valid_i = valid;
    top_->ctx_req_slot_i = slot_word;
    top_->ctx_req_depth_i = depth_word;
  }

  void check_reads() {
    const uint32_t granted = top_->ctx_req_ready_o & top_->ctx_req_valid_i;
    if (granted & (granted - 1)) fail("more than one context read granted in a cycle");
    for (int r = 0; r < kRequesters; ++r) {
      const bool rsp = (top_->ctx_rsp_valid_o >> r) & 1;
      const int id = requester_[r];
      if (rsp) {
        if (id < 0 || reads_[id].granted < 0 || cycle_ != reads_[id].granted + 2) {
          fail("context response to requester " + std::to_string(r) + " not two cycles after its grant");
        }
        check_response(reads_[id]);
        requester_[r] = -1;
      } else if (id >= 0 && reads_[id].granted >= 0 && cycle_ >= reads_[id].granted + 2) {
        fail("no context response to requester " + std::to_string(r) + " two cycles after its grant");
      }
      if ((granted >> r) & 1) reads_[requester_[r]].granted = cycle_;
    }
  }

  void check_response(const Read& read) {
    Group& group = groups_[read.group];
    const pra::Context& ctx = group.expected.ctx;
    const std::string where = "context read of group '" + group.name + "' depth " + std::to_string(read.depth) + ": ";
    const std::vector<uint32_t> job_seen(&top_->rsp_job_o[0], &top_->rsp_job_o[0] + 4);
    const int exp_raw = top_->rsp_exp_o & 63;
    std::string differ;
    auto compare = [&](const std::string& field, int64_t expected, int64_t seen) {
      if (expected != seen) differ += " " + field + " expected " + std::to_string(expected) + " seen " + std::to_string(seen) + ";";
    };
    if (job_seen != group.job_bits) {
      const int seq_seen = static_cast<int>(tb::get_bits(job_seen.data(), 111, 4));
      differ += " job differs (seq seen " + std::to_string(seq_seen) + ");";
    }
    compare("exp", ctx.exp, exp_raw >= 32 ? exp_raw - 64 : exp_raw);
    compare("rank_deficient", ctx.rank_deficient, top_->rsp_rank_o);
    compare("radius", ctx.radius, top_->rsp_radius_o);
    compare("seg_step", ctx.seg_step, top_->rsp_seg_step_o);
    compare("llr_scale.mant", ctx.scale_mant, top_->rsp_scale_mant_o);
    compare("llr_scale.exp", ctx.scale_exp, static_cast<int8_t>(top_->rsp_scale_exp_o));
    for (int t = 0; t < 8; ++t) {
      compare("perm[" + std::to_string(t) + "]", ctx.perm[t], static_cast<int>((top_->rsp_perm_o >> (3 * t)) & 7));
      compare("bias[" + std::to_string(t) + "]", ctx.bias[t],
              static_cast<int64_t>(tb::get_bits(&top_->rsp_bias_o[0], kMetricW * t, kMetricW)));
    }
    if (!differ.empty()) {
      fail(where + "slot " + std::to_string(read.slot) + ", granted at cycle " + std::to_string(read.granted) + ":" + differ);
    }
    for (int j = 0; j < pra::kMaxLayers; ++j) {
      const pra::CplxFx want = j <= read.depth ? ctx.l[read.depth][j] : pra::CplxFx{};
      const int64_t re = tb::get_signed(&top_->rsp_row_o[0], j * 2 * kLW, kLW);
      const int64_t im = tb::get_signed(&top_->rsp_row_o[0], j * 2 * kLW + kLW, kLW);
      if (re != want.re || im != want.im) {
        fail(where + "row entry " + std::to_string(j) + " expected (" + std::to_string(want.re) + ", " + std::to_string(want.im) +
             ") seen (" + std::to_string(re) + ", " + std::to_string(im) + ")");
      }
    }
    const int qam = static_cast<int>(group.job.qam[ctx.perm[read.depth]]);
    if (top_->rsp_qam_o != qam) fail(where + "qam expected " + std::to_string(qam) + " seen " + std::to_string(top_->rsp_qam_o));
    group.reads_owed--;
    ++checks_;
  }

  // DUMP
  void write_dump(const Group& group) {
    if (!dump_.is_open() || group.ctx_json.empty()) return;
    std::ostringstream z;
    z << "[";
    const int n = group.job.n_layers;
    for (int re = 0; re < group.re_count; ++re) {
      z << (re ? "," : "") << "[";
      for (int depth = 0; depth < n; ++depth) {
        const pra::CplxFx& value = group.z_seen[re * n + depth];
        z << (depth ? "," : "") << "[" << value.re << "," << value.im << "]";
      }
      z << "]";
    }
    z << "]";
    std::ostringstream line;
    line << "{\"name\":\"" << group.name << "\",\"job\":{\"n_rx\":" << group.job.n_rx << ",\"n_layers\":" << n << ",\"qam\":[";
    for (int layer = 0; layer < 8; ++layer) line << (layer ? "," : "") << static_cast<int>(group.job.qam[layer]);
    line << "],\"mmse\":" << group.job.mmse << ",\"downlink\":" << group.job.downlink << ",\"n0\":" << group.job.n0
         << ",\"alpha\":" << group.job.alpha << ",\"segments\":" << group.job.segments << ",\"gain\":" << group.job.gain
         << "},\"expect_rank\":" << (group.expect_rank < 0 ? "null" : (group.expect_rank ? "true" : "false"));
    if (group.first_layer >= 0) line << ",\"first_layer\":" << group.first_layer;
    if (group.checked_layer >= 0) line << ",\"layers_checked\":[" << group.checked_layer << "]";
    line << ",\"h\":[";
    for (int layer = 0; layer < n; ++layer) {
      line << (layer ? "," : "") << "[";
      for (int ant = 0; ant < group.job.n_rx; ++ant) line << (ant ? "," : "") << "[" << group.h[layer][ant].re << "," << group.h[layer][ant].im << "]";
      line << "]";
    }
    line << "],\"y\":[";
    for (int re = 0; re < group.re_count; ++re) {
      line << (re ? "," : "") << "[";
      for (int ant = 0; ant < group.job.n_rx; ++ant) line << (ant ? "," : "") << "[" << group.y[re][ant].re << "," << group.y[re][ant].im << "]";
      line << "]";
    }
    line << "],\"ctx\":" << group.ctx_json << ",\"z\":" << z.str() << "}}\n";
    dump_ << line.str();
  }

  // PHASES
  void run_until_drained(long limit = 400000) {
    const long start = cycle_;
    while (!gram_queue_.empty() || !whiten_queue_.empty() || !facts_owed_.empty() || !vectors_owed_.empty() ||
           !releases_.empty() || !reads_wanted_.empty() || busy_requesters()) {
      step();
      if (cycle_ - start > limit) fail("phase did not drain");
    }
    for (int slot = 0; slot < 4; ++slot) {
      if (slot_refs_[slot] != 0) fail("slot " + std::to_string(slot) + " still referenced after the drain");
    }
    for (int i = 0; i < 4; ++i) step();
    if (rank_events_ != flagged_facts_) {
      fail(std::to_string(flagged_facts_) + " flagged factorizations but " + std::to_string(rank_events_) +
           " rank_deficient events from pra_chol");
    }
  }

  bool busy_requesters() const {
    for (int r = 0; r < kRequesters; ++r) {
      if (requester_[r] >= 0) return true;
    }
    return false;
  }

  void reset(int cycles) {
    // Make a falling edge, because the design starts from random state
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
    gram_port_.offering = whiten_port_.offering = false;
    for (int i = 0; i < cycles; ++i) step();
    gram_queue_.clear();
    whiten_queue_.clear();
    gram_port_.position = whiten_port_.position = 0;
    facts_owed_.clear();
    vectors_owed_.clear();
    releases_.clear();
    reads_wanted_.clear();
    for (int r = 0; r < kRequesters; ++r) requester_[r] = -1;
    for (int slot = 0; slot < 4; ++slot) slot_refs_[slot] = 0;
    rank_events_ = flagged_facts_ = 0;
    top_->rst_ni = 1;
    first_after_reset_ = true;
    progress_ = cycle_;
  }

  void offer_now() {
    gram_port_.offering = !gram_queue_.empty();
    whiten_port_.offering = !whiten_queue_.empty();
  }

  // Fifth group while four groups hold every slot
  void slots_full(std::vector<Group> groups) {
    hold_releases_ = true;
    const size_t first = groups_.size();
    for (auto& group : groups) add(std::move(group));
    const size_t fifth = first + 4;
    while (vectors_owed_.size() > static_cast<size_t>(groups_[fifth].re_count) || !reads_wanted_.empty() || busy_requesters()) {
      step();
      if (cycle_ - progress_ > kWatchdog) fail("four groups did not load");
    }
    const uint32_t stalls_before = top_->stall_cycles_o;
    for (int i = 0; i < 1500; ++i) step();
    if (groups_[fifth].vectors_seen != 0) fail("fifth group dispatched while four groups held every slot");
    const uint32_t stalled = top_->stall_cycles_o - stalls_before;
    if (stalled == 0) fail("stall_cycles_o did not count the fifth group waiting for a slot");
    std::printf("tb_pra_group: fifth group waited %u cycles for a slot\n", stalled);
    hold_releases_ = false;
    for (auto& release : releases_) release.due = cycle_ + rng_.range(1, 400);
    run_until_drained();
    ++checks_;
  }

  // ACCESS
  tb::Random& rng() { return rng_; }
  long checks() const { return checks_; }
  void set_traffic(double beat_gap, double engine_stall, bool late) {
    beat_gap_ = beat_gap;
    engine_stall_ = engine_stall;
    late_releases_ = late;
  }
  bool started() const { return !gram_queue_.empty() && gram_port_.position > 2; }
  Vtb_pra_group* top() { return top_.get(); }

 private:
  VerilatedContext* context_;
  std::unique_ptr<Vtb_pra_group> top_;
  tb::Random rng_;
  std::ofstream dump_;
  std::vector<Group> groups_;
  std::deque<int> gram_queue_, whiten_queue_;
  Port gram_port_{&gram_queue_};
  Port whiten_port_{&whiten_queue_};
  std::deque<int> facts_owed_;
  std::deque<std::pair<int, int>> vectors_owed_;
  std::vector<Release> releases_;
  int releasing_[kEngines] = {-1, -1, -1, -1};
  std::deque<Read> reads_wanted_;
  std::vector<Read> reads_;
  int requester_[kRequesters] = {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1};
  int slot_refs_[4] = {0, 0, 0, 0};
  int slot_owner_[4] = {0, 0, 0, 0};
  uint32_t tags_[kEngines] = {0, 0, 0, 0};
  int next_seq_ = 0;
  bool hold_releases_ = false;
  bool late_releases_ = false;
  bool first_after_reset_ = false;
  double beat_gap_ = 0.2;
  double engine_stall_ = 0.3;
  long cycle_ = 0;
  long progress_ = 0;
  long checks_ = 0;
  long rank_events_ = 0;
  long flagged_facts_ = 0;
};

// CASES
double column_power(const tb::Matrix& h) {
  double sum = 0.0;
  for (const auto& row : h) {
    for (const auto& x : row) sum += std::norm(x);
  }
  return sum / h[0].size();
}

Group make_group(tb::Random& rng, const std::string& name, const tb::Matrix& h, int group_size, bool mmse) {
  Group group;
  group.name = name;
  group.h = tb::to_cols(h);
  const int n_rx = static_cast<int>(h.size());
  const int n_layers = static_cast<int>(h[0].size());
  pra::Job& job = group.job;
  job.n_rx = n_rx;
  job.n_layers = n_layers;
  for (int layer = 0; layer < pra::kMaxLayers; ++layer) job.qam[layer] = static_cast<pra::Qam>(rng.range(0, 3));
  job.k = rng.range(1, 64);
  job.segments = rng.range(1, 16);
  job.alpha = static_cast<uint16_t>(rng.range(16, 1024));
  job.gain = static_cast<uint16_t>(rng.range(256, 65535));
  job.group_size = group_size;
  job.mmse = mmse;
  job.fill = rng.chance(0.5) ? pra::Fill::kWorst : pra::Fill::kClamped;
  const tb::Matrix quantized = tb::to_matrix(group.h, n_rx);
  const double n0 = column_power(quantized) * std::pow(10.0, -rng.uniform(5.0, 35.0) / 10.0);
  job.n0 = tb::n0_raw(n0);
  group.y = tb::samples(rng, job, quantized, group_size, n0);
  group.re_count = group_size;
  return group;
}

Group random_group(tb::Random& rng, const std::string& name) {
  const int n = rng.range(1, 8);
  const int n_rx = rng.chance(0.4) ? 64 : rng.range(n, 64);
  const double conds[] = {1.0, 3.0, 10.0, 30.0, 100.0};
  const tb::Matrix h = tb::channel(rng, n_rx, n, conds[rng.range(0, 4)], rng.uniform(0.1, 0.9));
  Group group = make_group(rng, name, h, rng.range(1, 16), rng.chance(0.5));
  group.expect_rank = 0;
  return group;
}

std::vector<Group> directed_groups(tb::Random& rng) {
  std::vector<Group> groups;

  for (double spread : {10.0, 3.0}) {
    tb::Matrix h(4, std::vector<tb::Cd>(3));
    h[0][0] = 1.0;
    h[1][1] = spread;
    h[1][2] = spread;
    h[2][2] = 1.0 / spread;
    for (auto& row : h) {
      for (auto& x : row) x *= 0.8 / spread;
    }
    Group group = make_group(rng, "vblast trap, spread " + std::to_string(static_cast<int>(spread)), h, 4, false);
    group.job.qam = {pra::Qam::k64, pra::Qam::k64, pra::Qam::k64};
    group.first_layer = 0;
    groups.push_back(group);
  }

  for (int mmse = 0; mmse < 2; ++mmse) {
    for (int n : {2, 4, 8}) {
      tb::Matrix h = tb::channel(rng, 32, n, 10.0, 0.5);
      for (auto& row : h) row[n - 1] = row[0];
      Group group = make_group(rng, "identical columns n=" + std::to_string(n) + " mmse=" + std::to_string(mmse), h, 3, mmse);
      group.expect_rank = 1;
      groups.push_back(group);
    }
  }

  for (int n_rx : {4, 64}) {
    tb::Matrix q = tb::orthonormal(rng, n_rx, 2);
    double peak = 0.0;
    for (auto& row : q) {
      row[1] *= 0.02;
      peak = std::max({peak, std::abs(row[0].real()), std::abs(row[0].imag())});
    }
    for (auto& row : q) {
      for (auto& x : row) x *= std::min(1.0, 0.95 / peak);
    }
    Group group = make_group(rng, "QPSK and 256-QAM, norms 1 and 0.02, rx=" + std::to_string(n_rx), q, 8, n_rx == 64);
    group.job.qam = {pra::Qam::kQpsk, pra::Qam::k256};
    group.expect_rank = 0;
    group.checked_layer = 1;
    groups.push_back(group);
  }

  // Cuts in the samples and in the channel part
  for (int i = 0; i < 4; ++i) {
    Group group = random_group(rng, "cut in samples " + std::to_string(i));
    if (group.job.group_size < 2) group.job.group_size = 2;
    group.y.resize(group.job.group_size, group.y[0]);
    group.re_count = rng.range(1, group.job.group_size - 1);
    groups.push_back(group);
  }
  // Cut after a long pause in the samples, when the factorization is long done
  {
    tb::Matrix h = tb::channel(rng, 64, 4, 10.0, 0.6);
    Group group = make_group(rng, "cut after a pause", h, 16, true);
    group.re_count = 5;
    group.pause_cycles = 600;
    groups.push_back(group);
  }
  for (int i = 0; i < 3; ++i) {
    Group group = random_group(rng, "cut in channel " + std::to_string(i));
    group.drop = true;
    group.re_count = 0;
    groups.push_back(group);
  }
  return groups;
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);  // an assertion ends the run through gotFinish, so the case is printed
  const char* seed_arg = context->commandArgsPlusMatch("seed=");
  const uint64_t seed = (seed_arg && *seed_arg) ? std::strtoull(seed_arg + 6, nullptr, 10) : 1;
  const char* dump_arg = context->commandArgsPlusMatch("dump=");
  Chain chain(context.get(), seed);
  if (dump_arg && *dump_arg) chain.open_dump(dump_arg + 6);
  tb::Random& rng = chain.rng();

  chain.reset(5);

  // Directed groups, then random traffic with late releases
  chain.set_traffic(0.2, 0.3, false);
  for (auto& group : directed_groups(rng)) chain.add(std::move(group));
  chain.offer_now();
  chain.run_until_drained();
  chain.set_traffic(0.1, 0.4, true);
  for (int i = 0; i < 24; ++i) chain.add(random_group(rng, "random " + std::to_string(i)));
  chain.run_until_drained();

  // Every slot held by an older group
  std::vector<Group> held;
  for (int i = 0; i < 5; ++i) held.push_back(random_group(rng, "slots full " + std::to_string(i)));
  chain.set_traffic(0.0, 0.1, false);
  chain.slots_full(std::move(held));

  // Reset under traffic, with beats offered in the first cycle after reset
  chain.set_traffic(0.0, 0.3, true);
  for (int i = 0; i < 4; ++i) chain.add(random_group(rng, "before reset " + std::to_string(i)));
  for (int i = 0; i < 200000 && !chain.started(); ++i) chain.step();
  for (int i = 0, wait = rng.range(50, 400); i < wait; ++i) chain.step();
  chain.reset(4);
  for (int i = 0; i < 6; ++i) chain.add(random_group(rng, "after reset " + std::to_string(i)));
  chain.offer_now();
  chain.run_until_drained();

  std::printf("tb_pra_group: PASS (%ld checks)\n", chain.checks());
  chain.top()->final();
  write_coverage(*context);
  return 0;
}
