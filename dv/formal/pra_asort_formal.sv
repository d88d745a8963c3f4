// Formal harness of one sorter with banks of 8 entries in up to 4 segments.
module pra_asort_formal (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 cfg_valid_i,
    input pra_pkg::pra_sort_cfg_t                               cfg_i,
    input logic                                                 child_valid_i,
    input logic                   [  pra_pkg::MetricW-1:0]      child_metric_i,
    input logic                   [                   1:0]      child_sym_i,
    input logic                   [pra_pkg::StageCtxW-1:0]      child_vid_i,
    input logic                                                 child_eoa_i,
    input logic                                                 close_valid_i,
    input logic                   [pra_pkg::StageCtxW-1:0]      close_vid_i,
    input logic                   [                   1:0]      rd_req_i,
    input logic                   [                   1:0]      rd_bank_i,
    input logic                   [                   1:0][3:0] rd_seg_i,
    input logic                   [                   1:0][2:0] rd_index_i,
    input logic                   [                   1:0]      release_valid_i,
    input logic                   [                   1:0]      release_bank_i
);

  import pra_pkg::*;

  localparam int unsigned Depth = 8;
  localparam int unsigned Segments = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned ThrW = MetricW + 4;
  localparam int unsigned TallyW = 6;
  localparam logic [1:0] Free = 2'd0;  // bank states of the sorter
  localparam logic [1:0] Open = 2'd1;
  localparam logic [1:0] Closed = 2'd2;

  localparam pra_cfg_t Cfg = '{
      variant: VariantInline,
      max_rx: 16,
      num_engines: 1,
      max_layers: 2,
      max_k: 4,
      bank_depth: Depth,
      max_segments: Segments,
      ps_blocks: 1,
      psk_per_ps: 1,
      mac_lanes: 4,
      ctx_slots: 2,
      job_queue_depth: 2,
      engine_queue_depth: 1,
      engine_max_vectors: 2,
      engine_loop_vectors: 2,
      stage_contexts: 4,
      rob_depth: 4,
      axi_data_width: 64,
      axi_addr_width: 32,
      axi_id_width: 1,
      axi_max_bursts: 2
  };

  // The symbols play no part in placement, so the path carries two bits of them.
  typedef struct packed {
    logic [MetricW-1:0] metric;
    logic [1:0]         sym;
  } path_t;

  typedef struct packed {
    path_t                path;
    logic [StageCtxW-1:0] vid;
    logic                 eoa;
  } child_t;

  // DUT
  child_t child;
  logic   cfg_ready;
  logic   child_ready;
  logic   drop;

  assign child = '{
          path: '{metric: child_metric_i, sym: child_sym_i},
          vid: child_vid_i,
          eoa: child_eoa_i
      };

  pra_asort #(
      .Cfg   (Cfg),
      .path_t(path_t),
      .child_t(child_t)
  ) u_sort (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_valid_i     (cfg_valid_i),
      .cfg_ready_o     (cfg_ready),
      .cfg_i           (cfg_i),
      .child_valid_i   (child_valid_i),
      .child_ready_o   (child_ready),
      .child_i         (child),
      .close_valid_i   (close_valid_i),
      .close_vid_i     (close_vid_i),
      .bank_owner_o    (),
      .bank_owned_o    (),
      .bank_open_o     (),
      .bank_readable_o (),
      .bank_segments_o (),
      .seg_count_o     (),
      .rd_req_i        (rd_req_i),
      .rd_bank_i       (rd_bank_i),
      .rd_seg_i        (rd_seg_i),
      .rd_index_i      (rd_index_i),
      .rd_data_o       (),
      .release_valid_i (release_valid_i),
      .release_bank_i  (release_bank_i),
      .drop_o          (drop),
      .nearest_valid_o (),
      .nearest_vid_o   (),
      .nearest_radius_o(),
      .nearest_step_o  ()
  );

  // THRESHOLDS OF THE S2 BEAT
  // Threshold i is (i + 1) * step below the last segment and the radius from
  // there on, all from the configuration of the beat's own context.
  logic [StageCtxW-1:0] s2_vid;
  logic [MetricW-1:0] s2_metric;
  logic [MetricW-1:0] s2_radius;
  logic [MetricW-1:0] s2_step;
  logic [SegW-1:0] s2_segments;
  logic [Segments-1:0][ThrW-1:0] threshold;
  logic [Segments-1:0] reach;  // metric at or below some threshold up to i
  logic [Segments-1:0] free;  // segment in use and not full
  logic [ThrW-1:0] upper;
  logic [ThrW-1:0] lower;
  logic has_lower;
  logic in_range;
  logic write;
  logic [1:0] seg;

  assign s2_vid = u_sort.s2_q.vid;
  assign s2_metric = u_sort.s2_q.path.metric;
  assign s2_radius = u_sort.radius_q[s2_vid];
  assign s2_step = u_sort.step_q[s2_vid];
  assign s2_segments = u_sort.segments_q[s2_vid];
  assign write = u_sort.s2_write;
  assign seg = u_sort.s2_seg[1:0];

  always_comb begin
    for (int i = 0; i < Segments; i++) begin
      threshold[i] = (i + 1 < int'(s2_segments)) ? ThrW'(i + 1) * ThrW'(s2_step) : ThrW'(s2_radius);
    end
    for (int i = 0; i < Segments; i++) begin
      reach[i] = (i > 0 && reach[i-1]) || (ThrW'(s2_metric) <= threshold[i]);
      free[i] = (i < int'(u_sort.bank_segments_q[s2_vid[0]])) &&
          (u_sort.count[s2_vid[0]][i] != u_sort.bank_size_q[s2_vid[0]]);
    end

    // Current range of the target: above the highest non-full segment below it
    upper = threshold[seg];
    lower = '0;
    has_lower = 1'b0;
    for (int i = 0; i < Segments; i++) begin
      if ((i < int'(seg)) && free[i]) begin
        lower = threshold[i];
        has_lower = 1'b1;
      end
    end
    in_range = (ThrW'(s2_metric) <= upper) && (!has_lower || (ThrW'(s2_metric) > lower));
  end

  // GHOST COUNTS
  // Paths taken, stored and dropped, and stored per bank since its release
  logic [TallyW-1:0] taken_q;
  logic [TallyW-1:0] stored_q;
  logic [TallyW-1:0] dropped_q;
  logic [1:0][TallyW-1:0] bank_stored_q;
  logic [TallyW-1:0] in_flight;
  logic [1:0][TallyW-1:0] bank_count;
  logic child_take;

  assign child_take = child_valid_i && child_ready && !child_eoa_i;
  assign in_flight  = TallyW'(u_sort.s1_child) + TallyW'(u_sort.s2_child);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_count[b] = '0;
      for (int i = 0; i < Segments; i++) begin
        bank_count[b] = bank_count[b] + TallyW'(u_sort.count[b][i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      stored_q <= '0;
      dropped_q <= '0;
      bank_stored_q <= '0;
    end else begin
      taken_q   <= taken_q + TallyW'(child_take);
      stored_q  <= stored_q + TallyW'(write);
      dropped_q <= dropped_q + TallyW'(drop);
      for (int b = 0; b < 2; b++) begin
        if (u_sort.release_now[b]) begin
          bank_stored_q[b] <= '0;
        end else if (write && (u_sort.s2_bank == 1'(b))) begin
          bank_stored_q[b] <= bank_stored_q[b] + 1'b1;
        end
      end
    end
  end

  // STAGE CONTRACT
  // Reset in the first step, because the flops start from any value
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    if (rst_ni) begin
      assume (!cfg_valid_i || ((cfg_i.segments != '0) && (32'(cfg_i.segments) <= Segments)));
      assume (!close_valid_i || !u_sort.close_pending_q[close_vid_i]);

      // Extend sends children only after the configuration of their
      // attempt, and only inside its radius
      assume (!(u_sort.s1_advance && u_sort.s1_child) ||
          ((u_sort.segments_q[u_sort.s1_vid] != '0) &&
           (u_sort.s1_q.path.metric <= u_sort.radius_q[u_sort.s1_vid])));

      // Reads and releases of the next stage and the LLR unit
      assume (!(rd_req_i[0] && rd_req_i[1]) || (rd_bank_i[0] != rd_bank_i[1]));
      for (int p = 0; p < 2; p++) begin
        assume (!rd_req_i[p] || (2'(u_sort.bank_state_q[rd_bank_i[p]]) == Closed));
        assume (!rd_req_i[p] || (CountW'(rd_index_i[p]) < u_sort.count[rd_bank_i[p]][rd_seg_i[p]]));
        assume (!release_valid_i[p] || (2'(u_sort.bank_state_q[release_bank_i[p]]) == Closed));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Placement
      stored_below_radius : assert (!write || (s2_metric <= s2_radius));
      stored_in_range : assert (!write || in_range);
      reach_exact : assert (!u_sort.s2_child || (u_sort.s2_reach == reach));
      drop_only_when_full : assert (!drop || ((reach & free) == '0));
      write_open_bank : assert (!write || (2'(u_sort.bank_state_q[s2_vid[0]]) != Closed));
      write_by_owner :
      assert (!write || (u_sort.owner_valid_q[s2_vid[0]] && (u_sort.owner_q[s2_vid[0]] == s2_vid)));

      // Nothing lost or counted twice
      drop_count : assert (taken_q == stored_q + dropped_q + in_flight);
      for (int b = 0; b < 2; b++) begin
        assert (bank_count[b] == bank_stored_q[b]);
        for (int i = 0; i < Segments; i++) begin
          assert ((2'(u_sort.bank_state_q[b]) == Free) ||
              (u_sort.count[b][i] <= u_sort.bank_size_q[b]));
        end
      end
    end
  end

  // INDUCTION INVARIANTS
  function automatic logic [CountW-1:0] size_of(logic [SegW-1:0] segments);
    return ((segments == '0) || (32'(segments) > Segments)) ? '0 : CountW'(Depth / 32'(segments));
  endfunction

  // The S2 registers match the configuration of their context, which does
  // not change while a beat of the context is in S1 or S2.
  logic [1:0] s2_high;
  logic [ThrW:0] s2_excess;

  always_comb begin
    s2_high = '0;
    for (int h = 1; h < 4; h++) begin
      if (ThrW'(s2_metric) > ThrW'(4 * h) * ThrW'(s2_step)) begin
        s2_high = 2'(h);
      end
    end
    s2_excess = {1'b0, ThrW'(s2_metric)} + {1'b0, ~(ThrW'(4 * s2_high) * ThrW'(s2_step))};
  end

  always_comb begin
    if (rst_ni) begin
      for (int c = 0; c < 4; c++) begin
        assert (32'(u_sort.segments_q[c]) <= Segments);
      end
      if (u_sort.s2_child) begin
        assert (s2_segments != '0);
        assert (u_sort.s2_step_q == s2_step);
        assert (u_sort.s2_step3_q == 3 * (MetricW + 2)'(s2_step));
        assert (u_sort.s2_last_q == 4'(s2_segments - 1'b1));
        assert (u_sort.s2_in_radius_q == (s2_metric <= s2_radius));
        assert (u_sort.s2_high_q == s2_high);
        assert (u_sort.s2_positive_q == s2_excess[ThrW]);
        assert (u_sort.s2_rem_q == s2_excess[MetricW-1:0]);
        assert (2'(u_sort.bank_state_q[s2_vid[0]]) == Open);
        assert (u_sort.owner_valid_q[s2_vid[0]] && (u_sort.owner_q[s2_vid[0]] == s2_vid));
      end
      assert ((2'(u_sort.near_state_q) == 2'd0) || u_sort.s1_near_wait);
      for (int b = 0; b < 2; b++) begin
        assert (!u_sort.next_valid_q[b] || u_sort.owner_valid_q[b]);
        assert ((2'(u_sort.bank_state_q[b]) == Free) || u_sort.owner_valid_q[b]);
        assert (2'(u_sort.bank_state_q[b]) != 2'd3);
        assert ((2'(u_sort.bank_state_q[b]) != Free) || (bank_stored_q[b] == '0));
        assert ((2'(u_sort.bank_state_q[b]) == Free) ||
            ((32'(u_sort.bank_segments_q[b]) <= Segments) &&
             (u_sort.bank_size_q[b] == size_of(
            u_sort.bank_segments_q[b]
        ))));
        for (int i = 0; i < Segments; i++) begin
          assert ((2'(u_sort.bank_state_q[b]) != Free) || (u_sort.count[b][i] == '0));
          assert ((i < int'(u_sort.bank_segments_q[b])) || (u_sort.count[b][i] == '0));
        end
      end
    end
  end

endmodule
