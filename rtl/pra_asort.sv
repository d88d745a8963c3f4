// Distributed approximate sorter of one PS block with a ping-pong bank pair.
module pra_asort #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type path_t = pra_pkg::pra_path_t,
    parameter type child_t = pra_pkg::pra_child_t,
    parameter type sort_cfg_t = pra_pkg::pra_sort_cfg_t,
    localparam int unsigned Depth = Cfg.bank_depth,
    localparam int unsigned Segments = pra_pkg::MaxSegments,
    localparam int unsigned CountW = $clog2(pra_pkg::BankDepth + 1),
    localparam int unsigned AddrW = $clog2(pra_pkg::BankDepth),
    localparam int unsigned Contexts = Cfg.stage_contexts
) (
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   cfg_valid_i,
    output logic                                                                   cfg_ready_o,
    input  sort_cfg_t                                                              cfg_i,
    input  logic                                                                   child_valid_i,
    output logic                                                                   child_ready_o,
    input  child_t                                                                 child_i,
    input  logic                                                                   close_valid_i,
    input  logic      [pra_pkg::StageCtxW-1:0]                                     close_vid_i,
    output logic      [                   1:0][pra_pkg::StageCtxW-1:0]             bank_owner_o,
    output logic      [                   1:0]                                     bank_owned_o,
    output logic      [                   1:0]                                     bank_open_o,
    output logic      [                   1:0]                                     bank_readable_o,
    output logic      [                   1:0][     pra_pkg::SegW-1:0]             bank_segments_o,
    output logic      [                   1:0][          Segments-1:0][CountW-1:0] seg_count_o,
    input  logic      [                   1:0]                                     rd_req_i,
    input  logic      [                   1:0]                                     rd_bank_i,
    input  logic      [                   1:0][  pra_pkg::SegIdxW-1:0]             rd_seg_i,
    input  logic      [                   1:0][             AddrW-1:0]             rd_index_i,
    output path_t     [                   1:0]                                     rd_data_o,
    input  logic      [                   1:0]                                     release_valid_i,
    input  logic      [                   1:0]                                     release_bank_i,
    output logic                                                                   drop_o,
    output logic                                                                   nearest_valid_o,
    output logic      [pra_pkg::StageCtxW-1:0]                                     nearest_vid_o,
    output logic      [  pra_pkg::MetricW-1:0]                                     nearest_radius_o,
    output logic      [  pra_pkg::MetricW-1:0]                                     nearest_step_o
);

  import pra_pkg::*;

  localparam int unsigned ThrW = MetricW + 4;  // i * step without saturation
  localparam int unsigned BitW = $clog2(RecipW);

  typedef enum logic [1:0] {
    BankFree   = 2'd0,
    BankOpen   = 2'd1,
    BankClosed = 2'd2
  } bank_state_e;

  typedef enum logic [1:0] {
    NearIdle    = 2'd0,
    NearProduct = 2'd1,
    NearStep    = 2'd2
  } near_state_e;

  // Entries per segment, floor(64 / l)
  function automatic logic [CountW-1:0] seg_size(logic [SegW-1:0] segments);
    logic [CountW-1:0] size;
    size = '0;
    for (int l = 1; l <= int'(MaxSegments); l++) begin
      if (32'(segments) == l) begin
        size = CountW'(int'(BankDepth) / l);
      end
    end
    return size;
  endfunction

  // First entry of a segment, formed where it is used rather than kept per
  // segment, because the product is narrow and the paths have slack.
  function automatic logic [AddrW-1:0] seg_base(logic [SegIdxW-1:0] seg, logic [CountW-1:0] size);
    return AddrW'(seg * size);
  endfunction

  // Segment i exists only for l > i, so it never holds more than
  // floor(64 / (i + 1)) paths, and its count is kept at that width.
  function automatic int unsigned count_width(int unsigned seg);
    return $clog2(BankDepth / (seg + 1) + 1);
  endfunction

  // RESET RELEASE
  // Ready outputs stay low in the first cycle after reset.
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // CONFIGURATION PER CONTEXT
  logic [Contexts-1:0] near_mode_q;
  logic [Contexts-1:0][MetricW-1:0] radius_q;
  logic [Contexts-1:0][MetricW-1:0] step_q;
  logic [Contexts-1:0][SegW-1:0] segments_q;
  logic [Contexts-1:0] near_done_q;
  logic [Contexts-1:0] close_pending_q;

  // BANK STATE
  bank_state_e [1:0] bank_state_q;
  logic [1:0][Segments-1:0][CountW-1:0] count;  // zero-extended segment counts
  logic [1:0][SegW-1:0] bank_segments_q;
  logic [1:0][CountW-1:0] bank_size_q;
  logic [1:0] owner_valid_q;
  logic [1:0][StageCtxW-1:0] owner_q;
  logic [1:0] next_valid_q;
  logic [1:0][StageCtxW-1:0] next_q;

  // PIPELINE REGISTERS
  logic s1_valid_q;
  child_t s1_q;
  logic s2_valid_q;
  child_t s2_q;
  logic [1:0] s2_high_q;  // high bits of the quotient
  logic [MetricW-1:0] s2_rem_q;  // metric - 4 * high * step - 1
  logic s2_positive_q;  // metric above 4 * high * step
  logic [MetricW-1:0] s2_step_q;
  logic [MetricW+1:0] s2_step3_q;
  logic [SegIdxW-1:0] s2_last_q;  // last segment, l - 1
  logic s2_in_radius_q;

  // Beats of a context still in the pipeline
  logic [Contexts-1:0] ctx_busy;

  always_comb begin
    ctx_busy = '0;
    if (s1_valid_q) begin
      ctx_busy[s1_q.vid] = 1'b1;
    end
    if (s2_valid_q) begin
      ctx_busy[s2_q.vid] = 1'b1;
    end
  end

  // INPUT STAGE HOLD
  logic [StageCtxW-1:0] s1_vid;
  logic s1_bank;
  logic s1_child;
  logic s1_owns;
  logic s1_near_wait;
  logic s1_hold;
  logic s1_advance;

  assign s1_vid = s1_q.vid;
  assign s1_bank = s1_vid[0];
  assign s1_child = s1_valid_q && !s1_q.eoa;
  assign s1_owns = owner_valid_q[s1_bank] && (owner_q[s1_bank] == s1_vid);
  assign s1_near_wait = s1_child && near_mode_q[s1_vid] && !near_done_q[s1_vid];
  assign s1_hold = s1_near_wait || (s1_child && (!s1_owns || (bank_state_q[s1_bank] == BankClosed)));
  assign s1_advance = s1_valid_q && !s1_hold;

  assign child_ready_o = live_q && (!s1_valid_q || s1_advance);
  assign cfg_ready_o = live_q && !ctx_busy[cfg_i.vid] && !close_pending_q[cfg_i.vid];

  logic cfg_take;
  logic child_take;
  assign cfg_take   = cfg_valid_i && cfg_ready_o;
  assign child_take = child_valid_i && child_ready_o;

  // NEAREST-POINT RADIUS
  // The one child of a nearest-mode attempt waits in S1 while the radius
  // m + r and its step are formed. The radius is written into the context in
  // the first cycle. The step needs at most one product per attempt, so it is
  // formed one bit of seg_recip(l) a cycle, low bit first, and the rounding
  // constant 2^15 enters as the carry of bit 15. The radius is formed also
  // while the child waits for its bank.
  near_state_e near_state_q;
  logic [BitW-1:0] near_bit_q;
  logic [MetricW-1:0] near_acc_q;  // product bits above the current one
  logic near_low_q;  // product bit 16 after the last step
  logic [MetricW:0] near_sum;
  logic [MetricW-1:0] near_radius;
  logic [RecipW-1:0] near_recip;
  logic [MetricW-1:0] near_addend;
  logic [MetricW:0] near_partial;
  logic [MetricW-1:0] near_step;
  logic near_start;
  logic near_write;

  assign near_sum = {1'b0, s1_q.path.metric} + {1'b0, radius_q[s1_vid]};
  assign near_radius = near_sum[MetricW] ? '1 : near_sum[MetricW-1:0];
  assign near_recip = seg_recip(segments_q[s1_vid]);
  assign near_addend = near_recip[near_bit_q] ? radius_q[s1_vid] : '0;
  assign near_partial = {1'b0, near_acc_q} + {1'b0, near_addend}
      + (MetricW + 1)'(near_bit_q == BitW'(RecipFracW - 1));

  // The step is at most the radius, so the top accumulator bit is zero and
  // the step needs no saturation.
  assign near_step = {near_acc_q[MetricW-2:0], near_low_q};
  assign near_start = (near_state_q == NearIdle) && s1_near_wait;
  assign near_write = (near_state_q == NearStep);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_state_q <= NearIdle;
      near_bit_q   <= '0;
    end else begin
      unique case (near_state_q)
        NearIdle: begin
          if (s1_near_wait) begin
            near_state_q <= NearProduct;
          end
          near_bit_q <= '0;
        end
        NearProduct: begin
          if (near_bit_q == BitW'(RecipW - 1)) begin
            near_state_q <= NearStep;
          end
          near_bit_q <= near_bit_q + 1'b1;
        end
        default: near_state_q <= NearIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (near_start) begin
      near_acc_q <= '0;
    end
    if (near_state_q == NearProduct) begin
      near_acc_q <= near_partial[MetricW:1];
      near_low_q <= near_partial[0];
    end
  end

  // The report follows the write by one cycle. The child is still in S1
  // then, and the step register holds until the next start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nearest_valid_o <= 1'b0;
    end else begin
      nearest_valid_o <= near_write;
    end
  end

  assign nearest_vid_o = s1_vid;
  assign nearest_radius_o = radius_q[s1_vid];
  assign nearest_step_o = near_step;

  // OWNERSHIP
  // A release hands the bank to its next owner. A configuration of any
  // context other than the owner makes it the owner of a bank without one or
  // else its next owner.
  logic [StageCtxW-1:0] cfg_vid;
  logic cfg_bank;
  logic [1:0] release_now;
  logic [1:0] base_owner_valid;
  logic [1:0][StageCtxW-1:0] base_owner;
  logic [1:0] base_next_valid;
  logic [1:0] cfg_reload;
  logic [1:0] cfg_owner;
  logic [1:0] cfg_next;

  assign cfg_vid  = cfg_i.vid;
  assign cfg_bank = cfg_vid[0];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      release_now[b] = (bank_state_q[b] == BankClosed) &&
          ((release_valid_i[0] && (release_bank_i[0] == 1'(b))) ||
           (release_valid_i[1] && (release_bank_i[1] == 1'(b))));
      base_owner_valid[b] = release_now[b] ? next_valid_q[b] : owner_valid_q[b];
      base_owner[b] = release_now[b] ? next_q[b] : owner_q[b];
      base_next_valid[b] = release_now[b] ? 1'b0 : next_valid_q[b];
      cfg_reload[b] = cfg_take && (cfg_bank == 1'(b)) && base_owner_valid[b]
          && (base_owner[b] == cfg_vid) && (release_now[b] || (bank_state_q[b] != BankClosed));
      cfg_owner[b] = cfg_take && (cfg_bank == 1'(b)) && !base_owner_valid[b];
      cfg_next[b] = cfg_take && (cfg_bank == 1'(b)) && !cfg_reload[b] && !cfg_owner[b];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_valid_q <= '0;
      owner_q <= '0;
      next_valid_q <= '0;
      next_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        owner_valid_q[b] <= base_owner_valid[b] || cfg_owner[b];
        next_valid_q[b]  <= base_next_valid[b] || cfg_next[b];
        if (cfg_owner[b]) begin
          owner_q[b] <= cfg_vid;
        end else begin
          owner_q[b] <= base_owner[b];
        end
        if (cfg_next[b]) begin
          next_q[b] <= cfg_vid;
        end
      end
    end
  end

  // CONFIGURATION
  // A child leaves S1 only when its context owns the bank, so S1 takes the
  // thresholds straight from the configuration of its own context.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_mode_q <= '0;
      near_done_q <= '0;
      segments_q  <= '0;
    end else begin
      for (int c = 0; c < int'(Contexts); c++) begin
        if (cfg_take && (cfg_vid == StageCtxW'(c))) begin
          near_mode_q[c] <= cfg_i.nearest;
          segments_q[c]  <= cfg_i.segments;
          near_done_q[c] <= 1'b0;
        end
        if (near_write && (s1_vid == StageCtxW'(c))) begin
          near_done_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < int'(Contexts); c++) begin
      if (cfg_take && (cfg_vid == StageCtxW'(c))) begin
        radius_q[c] <= cfg_i.radius;
        step_q[c]   <= cfg_i.seg_step;
      end
      if (near_start && (s1_vid == StageCtxW'(c))) begin
        radius_q[c] <= near_radius;
      end
      if (near_write && (s1_vid == StageCtxW'(c))) begin
        step_q[c] <= near_step;
      end
    end
  end

  // S1: QUOTIENT, HIGH BITS
  // A child goes to the lowest segment i with metric <= (i + 1) * step, so
  // placement needs q, the number of k in 1 to 15 with metric > k * step.
  // S1 finds the high two bits of q against 4, 8 and 12 steps and passes the
  // remainder on. S2 finds the low two bits against 1, 2 and 3 steps. This
  // takes six comparisons instead of fifteen.
  logic [MetricW-1:0] s1_step;
  logic [3:0][ThrW:0] s1_diff;  // metric - 4h * step - 1, carry set if positive
  logic [1:0] s1_high;

  assign s1_step = step_q[s1_vid];

  always_comb begin
    for (int h = 0; h < 4; h++) begin
      s1_diff[h] = {1'b0, ThrW'(s1_q.path.metric)} + {1'b0, ~(ThrW'(4 * h) * ThrW'(s1_step))};
    end
    s1_high = 2'd0;
    for (int h = 1; h < 4; h++) begin
      if (s1_diff[h][ThrW]) begin
        s1_high = 2'(h);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (child_take) begin
        s1_valid_q <= 1'b1;
      end else if (s1_advance) begin
        s1_valid_q <= 1'b0;
      end
      s2_valid_q <= s1_advance;
    end
  end

  // S2 takes S1 every cycle, because it is used only when s2_valid_q is set.
  always_ff @(posedge clk_i) begin
    if (child_take) begin
      s1_q <= child_i;
    end
    s2_q <= s1_q;
    s2_high_q <= s1_high;
    s2_rem_q <= s1_diff[s1_high][MetricW-1:0];
    s2_positive_q <= s1_diff[s1_high][ThrW];
    s2_step_q <= s1_step;
    s2_step3_q <= (MetricW + 2)'(s1_step) + (MetricW + 2)'({s1_step, 1'b0});
    s2_last_q <= SegIdxW'(segments_q[s1_vid] - 1'b1);
    s2_in_radius_q <= (s1_q.path.metric <= radius_q[s1_vid]);
  end

  // S2: HAND-OVER PICK
  // The pick and the count update share one cycle, so a child right behind
  // one that fills a segment already sees it full.
  logic s2_bank;
  logic s2_child;
  logic [1:0] s2_low;
  logic [SegIdxW-1:0] s2_quotient;
  logic [Segments-1:0] s2_reach;
  logic [Segments-1:0] s2_free;
  logic [Segments-1:0] s2_cand;
  logic [SegIdxW-1:0] s2_seg;
  logic s2_found;
  logic s2_write;
  logic [CountW-1:0] s2_count;
  logic [AddrW-1:0] s2_addr;

  assign s2_bank  = s2_q.vid[0];
  assign s2_child = s2_valid_q && !s2_q.eoa;

  // Segments below the last reach a child from the first multiple of the step
  // above its metric, and the last segment and those above it also within
  // the radius.
  always_comb begin
    s2_low = 2'd0;
    if (s2_positive_q) begin
      if ((MetricW + 2)'(s2_rem_q) >= s2_step3_q) begin
        s2_low = 2'd3;
      end else if ((MetricW + 1)'(s2_rem_q) >= {s2_step_q, 1'b0}) begin
        s2_low = 2'd2;
      end else if (s2_rem_q >= s2_step_q) begin
        s2_low = 2'd1;
      end
    end
    s2_quotient = {s2_high_q, s2_low};
    for (int i = 0; i < int'(Segments); i++) begin
      s2_reach[i] = ((s2_quotient <= SegIdxW'(i)) && (s2_quotient < s2_last_q)) ||
          ((SegIdxW'(i) >= s2_last_q) && s2_in_radius_q);
    end
  end

  always_comb begin
    for (int i = 0; i < int'(Segments); i++) begin
      s2_free[i] = (i < int'(bank_segments_q[s2_bank])) &&
          (count[s2_bank][i] != bank_size_q[s2_bank]);
    end
    s2_cand  = s2_reach & s2_free;
    s2_found = 1'b0;
    s2_seg   = '0;
    for (int i = int'(Segments) - 1; i >= 0; i--) begin
      if (s2_cand[i]) begin
        s2_found = 1'b1;
        s2_seg   = SegIdxW'(i);
      end
    end
    s2_write = s2_child && s2_found;
    s2_count = count[s2_bank][s2_seg];
    s2_addr  = seg_base(s2_seg, bank_size_q[s2_bank]) + AddrW'(s2_count);
  end

  assign drop_o = s2_child && !s2_found;

  // BANK STATE, COUNTS, CLOSE AND RELEASE
  // A close of a context takes effect once the context owns its bank and
  // its beats have left the pipeline.
  logic [1:0] claim;
  logic [1:0] close_now;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      claim[b] = s1_advance && s1_child && (s1_bank == 1'(b)) && (bank_state_q[b] == BankFree);
      close_now[b] = owner_valid_q[b] && close_pending_q[owner_q[b]] && !ctx_busy[owner_q[b]]
          && (bank_state_q[b] != BankClosed);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < 2; b++) begin
        bank_state_q[b] <= BankFree;
      end
      close_pending_q <= '0;
      bank_segments_q <= '0;
      bank_size_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (release_now[b]) begin
          bank_state_q[b] <= BankFree;
        end else if (close_now[b]) begin
          bank_state_q[b] <= BankClosed;
        end else if (claim[b]) begin
          bank_state_q[b] <= BankOpen;
        end

        if (claim[b] || (close_now[b] && (bank_state_q[b] == BankFree))) begin
          bank_segments_q[b] <= segments_q[owner_q[b]];
          bank_size_q[b] <= seg_size(segments_q[owner_q[b]]);
        end
      end

      for (int c = 0; c < int'(Contexts); c++) begin
        if (close_valid_i && (close_vid_i == StageCtxW'(c))) begin
          close_pending_q[c] <= 1'b1;
        end else if (close_now[c%2] && (owner_q[c%2] == StageCtxW'(c))) begin
          close_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  // SEGMENT COUNTS
  // One incrementer serves all 32 counts.
  logic [CountW-1:0] s2_count_next;
  assign s2_count_next = s2_count + 1'b1;

  for (genvar b = 0; b < 2; b++) begin : gen_bank_count
    for (genvar i = 0; i < int'(Segments); i++) begin : gen_count
      localparam int unsigned Width = count_width(i);
      logic [Width-1:0] count_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else if (release_now[b]) begin
          count_q <= '0;
        end else if (s2_write && (s2_bank == 1'(b)) && (s2_seg == SegIdxW'(i))) begin
          count_q <= s2_count_next[Width-1:0];
        end
      end

      assign count[b][i] = CountW'(count_q);
    end
  end

  // BANKS
  path_t [1:0] ram_rdata;
  logic  [1:0] rd_port_bank_q;

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    logic rd_hit0;
    logic rd_hit1;
    logic wr_hit;
    logic [SegIdxW-1:0] rd_seg;
    logic [AddrW-1:0] rd_index;
    logic [AddrW-1:0] rd_addr;

    assign rd_hit0  = rd_req_i[0] && (rd_bank_i[0] == 1'(b));
    assign rd_hit1  = rd_req_i[1] && (rd_bank_i[1] == 1'(b));
    assign wr_hit   = s2_write && (s2_bank == 1'(b));
    assign rd_seg   = rd_hit1 ? rd_seg_i[1] : rd_seg_i[0];
    assign rd_index = rd_hit1 ? rd_index_i[1] : rd_index_i[0];
    assign rd_addr  = seg_base(rd_seg, bank_size_q[b]) + rd_index;

    pra_ram_1p #(
        .Depth (Depth),
        .data_t(path_t)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (wr_hit || rd_hit0 || rd_hit1),
        .we_i   (wr_hit),
        .addr_i (wr_hit ? s2_addr : rd_addr),
        .wdata_i(s2_q.path),
        .rdata_o(ram_rdata[b])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (rd_req_i[p]) begin
        rd_port_bank_q[p] <= rd_bank_i[p];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rd_data_o[p] = ram_rdata[rd_port_bank_q[p]];
    end
  end

  // STATUS
  always_comb begin
    for (int v = 0; v < 2; v++) begin
      bank_open_o[v] = (bank_state_q[v] == BankOpen);
      bank_readable_o[v] = (bank_state_q[v] == BankClosed);
    end
  end

  assign bank_owner_o = owner_q;
  assign bank_owned_o = owner_valid_q;

  assign bank_segments_o = bank_segments_q;
  assign seg_count_o = count;

  // CONFIGURATION CHECK
  if (Contexts > (1 << StageCtxW)) begin : gen_contexts_check
    $fatal(1, "pra_asort: %0d stage contexts need more than %0d vid bits", Contexts, StageCtxW);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // Threshold i is (i + 1) * step below the last segment and the radius from
  // there on.
  function automatic logic [ThrW-1:0] threshold(logic [MetricW-1:0] step,
                                                logic [MetricW-1:0] radius,
                                                logic [SegW-1:0] segments, int unsigned i);
    if (i + 1 < int'(segments)) return ThrW'(i + 1) * ThrW'(step);
    return ThrW'(radius);
  endfunction

  // Current range of the target segment: (t_k, t_j] for the highest non-full
  // segment k below j, or [0, t_j] when there is none.
  logic s2_in_range;
  logic [ThrW-1:0] s2_upper;
  logic [ThrW-1:0] s2_lower;
  logic s2_has_lower;

  always_comb begin
    s2_upper = threshold(step_q[s2_q.vid], radius_q[s2_q.vid], segments_q[s2_q.vid], 32'(s2_seg));
    s2_lower = '0;
    s2_has_lower = 1'b0;
    for (int i = 0; i < int'(Segments); i++) begin
      if ((i < int'(s2_seg)) && s2_free[i]) begin
        s2_lower = threshold(step_q[s2_q.vid], radius_q[s2_q.vid], segments_q[s2_q.vid], i);
        s2_has_lower = 1'b1;
      end
    end
    s2_in_range = (ThrW'(s2_q.path.metric) <= s2_upper) &&
        (!s2_has_lower || (ThrW'(s2_q.path.metric) > s2_lower));
  end

  // Reach straight from the thresholds
  logic [Segments-1:0] s2_reach_direct;
  logic s2_reach_any;

  always_comb begin
    s2_reach_any = 1'b0;
    for (int i = 0; i < int'(Segments); i++) begin
      s2_reach_any = s2_reach_any ||
          (ThrW'(s2_q.path.metric) <=
           threshold(step_q[s2_q.vid], radius_q[s2_q.vid], segments_q[s2_q.vid], i));
      s2_reach_direct[i] = s2_reach_any;
    end
  end

  reach_exact_a :
  assert property (@(posedge clk_i) disable iff (sva_off) s2_child |-> (s2_reach == s2_reach_direct))
  else $error("pra_asort: reach %0h, thresholds give %0h", s2_reach, s2_reach_direct);

  cfg_segments_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      cfg_valid_i |-> (cfg_i.segments != '0) && (32'(cfg_i.segments) <= MaxSegments))
  else $error("pra_asort: segment count %0d", cfg_i.segments);

  stored_below_radius_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      s2_write |-> (s2_q.path.metric <= radius_q[s2_q.vid]))
  else $error("pra_asort: stored path %0h above radius %0h", s2_q.path.metric, radius_q[s2_q.vid]);

  stored_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) s2_write |-> s2_in_range)
  else $error("pra_asort: path %0h stored outside segment %0d", s2_q.path.metric, s2_seg);

  child_in_radius_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      s1_advance && s1_child |-> (s1_q.path.metric <= radius_q[s1_vid]))
  else $error("pra_asort: child %0h above radius %0h", s1_q.path.metric, radius_q[s1_vid]);

  no_write_closed_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      s2_write |-> (bank_state_q[s2_bank] != BankClosed))
  else $error("pra_asort: write to bank %0d while it is read", s2_bank);

  count_in_width_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      s2_write |-> (32'(count[s2_bank][s2_seg]) < BankDepth / (32'(s2_seg) + 1)))
  else $error("pra_asort: segment %0d count beyond its width", s2_seg);

  write_by_owner_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      s2_write |-> owner_valid_q[s2_bank] && (owner_q[s2_bank] == s2_q.vid))
  else $error("pra_asort: context %0d writes bank %0d it does not own", s2_q.vid, s2_bank);

  two_owners_at_most_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      cfg_next[cfg_bank] |-> !base_next_valid[cfg_bank] || (next_q[cfg_bank] == cfg_vid))
  else $error("pra_asort: third owner context %0d for bank %0d", cfg_vid, cfg_bank);

  for (genvar b = 0; b < 2; b++) begin : gen_bank_assert
    next_needs_owner_a :
    assert property (@(posedge clk_i) disable iff (sva_off) next_valid_q[b] |-> owner_valid_q[b])
    else $error("pra_asort: bank %0d has a next owner but no owner", b);
  end

  for (genvar p = 0; p < 2; p++) begin : gen_port_assert
    read_closed_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        rd_req_i[p] |-> (bank_state_q[rd_bank_i[p]] == BankClosed))
    else $error("pra_asort: port %0d reads bank %0d that is not closed", p, rd_bank_i[p]);

    read_in_count_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        rd_req_i[p] |-> (CountW'(rd_index_i[p]) < count[rd_bank_i[p]][rd_seg_i[p]]))
    else $error("pra_asort: port %0d reads beyond the segment count", p);

    release_closed_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        release_valid_i[p] |-> (bank_state_q[release_bank_i[p]] == BankClosed))
    else $error("pra_asort: release of bank %0d that is not closed", release_bank_i[p]);
  end

  ports_apart_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      rd_req_i[0] && rd_req_i[1] |-> (rd_bank_i[0] != rd_bank_i[1]))
  else $error("pra_asort: both read ports on one bank");

  child_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      child_valid_i && !child_ready_o |=> child_valid_i && $stable(
      child_i
  ))
  else $error("pra_asort: child changed while held");

  cfg_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      cfg_valid_i && !cfg_ready_o |=> cfg_valid_i && $stable(
      cfg_i
  ))
  else $error("pra_asort: configuration changed while held");

  close_once_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      close_valid_i |-> !close_pending_q[close_vid_i])
  else $error("pra_asort: second close of vid %0d", close_vid_i);

  no_ready_in_reset_a :
  assert property (@(posedge clk_i) !live_q |-> !child_ready_o && !cfg_ready_o)
  else $error("pra_asort: ready in the first cycle after reset");
`endif

endmodule
