// Formal harness of the fetch walker over three sorters of 4 entries in 3 segments.
module pra_asort_walk_formal #(
    parameter int unsigned Lanes = `WALK_LANES,
    localparam int unsigned Sorters = 3,
    localparam int unsigned Depth = 4,
    localparam int unsigned Segments = 3,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             start_i,
    input logic [pra_pkg::KW-1:0]                           k_i,
    input logic [    Sorters-1:0][Segments-1:0][CountW-1:0] count_i,
    input logic                                             advance_i
);

  import pra_pkg::*;

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Paths = Sorters * Depth;
  localparam int unsigned TallyW = $clog2(Paths + 1);

  localparam pra_cfg_t Cfg = '{
      variant: VariantInline,
      max_rx: 16,
      num_engines: 1,
      max_layers: 2,
      max_k: 4,
      bank_depth: Depth,
      max_segments: Segments,
      ps_blocks: Sorters,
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

  // DUT
  logic active;
  logic empty;
  logic [Lanes-1:0][$clog2(Sorters)-1:0] lane_sorter;
  logic [Lanes-1:0] lane_valid;
  logic [SegIdxW-1:0] seg;
  logic [AddrW-1:0] index;
  logic last;

  pra_asort_walk #(
      .Cfg  (Cfg),
      .Lanes(Lanes)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .k_i          (k_i),
      .count_i      (count_i),
      .advance_i    (advance_i),
      .active_o     (active),
      .empty_o      (empty),
      .lane_sorter_o(lane_sorter),
      .lane_valid_o (lane_valid),
      .seg_o        (seg),
      .index_o      (index),
      .last_o       (last)
  );

  logic [$clog2(Segments)-1:0] seg_index;
  assign seg_index = seg[$clog2(Segments)-1:0];

  function automatic int unsigned bank_paths(logic [Segments-1:0][CountW-1:0] counts);
    int unsigned sum;
    sum = 0;
    for (int s = 0; s < Segments; s++) begin
      sum += 32'(counts[s]);
    end
    return sum;
  endfunction

  // GHOST STATE
  // Paths fetched in the current walk, and the paths and K it started with
  logic [Sorters-1:0][Segments-1:0][Depth-1:0] fetched_q;
  logic [Sorters-1:0][Segments-1:0][Depth-1:0] stored;
  logic [Sorters-1:0][Segments-1:0][Depth-1:0] fetch_now;
  logic [TallyW-1:0] fetched_count_q;
  logic [TallyW-1:0] stored_count;
  logic [TallyW-1:0] fetch_now_count;
  logic [KW-1:0] k_q;

  always_comb begin
    stored = '0;
    stored_count = '0;
    for (int b = 0; b < Sorters; b++) begin
      for (int s = 0; s < Segments; s++) begin
        for (int i = 0; i < Depth; i++) begin
          stored[b][s][i] = (CountW'(i) < count_i[b][s]);
          stored_count = stored_count + TallyW'(stored[b][s][i]);
        end
      end
    end
    fetch_now = '0;
    fetch_now_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_valid[lane]) begin
        fetch_now[lane_sorter[lane]][seg_index][index] = 1'b1;
        fetch_now_count = fetch_now_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q <= '0;
      fetched_count_q <= '0;
      k_q <= '0;
    end else if (start_i) begin
      fetched_q <= '0;
      fetched_count_q <= '0;
      k_q <= k_i;
    end else begin
      fetched_q <= fetched_q | fetch_now;
      fetched_count_q <= fetched_count_q + fetch_now_count;
    end
  end

  // FETCH CONTRACT
  logic first_q = 1'b1;
  logic [Sorters-1:0][Segments-1:0][CountW-1:0] count_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
    count_q <= count_i;
  end

  always_comb begin
    assume (!first_q || !rst_ni);
    if (rst_ni) begin
      assume (!start_i || !active);
      assume (!active || (count_i == count_q));
      for (int b = 0; b < Sorters; b++) begin
        assume (bank_paths(count_i[b]) <= Depth);
      end
    end
  end

  // PROPERTIES
  // A lane fetches a stored path not yet fetched in this walk, after every
  // stored path of the lower segments and of the lower rows of its segment.
  logic [Sorters-1:0][Segments-1:0][Depth-1:0] ahead;
  logic [TallyW-1:0] expected_total;

  always_comb begin
    ahead = '0;
    for (int b = 0; b < Sorters; b++) begin
      for (int s = 0; s < Segments; s++) begin
        for (int i = 0; i < Depth; i++) begin
          ahead[b][s][i] = (s < int'(seg)) || ((s == int'(seg)) && (i < int'(index)));
        end
      end
    end
    expected_total = (32'(k_q) < 32'(stored_count)) ? TallyW'(k_q) : stored_count;
  end

  always_comb begin
    if (rst_ni) begin
      fetch_stored : assert ((fetch_now & ~stored) == '0);
      fetch_once : assert ((fetch_now & fetched_q) == '0);
      fetch_lanes_apart : assert (32'(fetch_now_count) == $countones(fetch_now));
      fetch_in_order : assert (!(|lane_valid) || ((stored & ahead & ~fetched_q) == '0));
      fetch_within_k : assert (32'(fetched_count_q) + 32'(fetch_now_count) <= 32'(k_q));
      walk_complete : assert (!last || (fetched_count_q + fetch_now_count == expected_total));
      fetch_only_active : assert (active || (lane_valid == '0));
    end
  end

  // INDUCTION INVARIANTS
  // While active, the walk has fetched exactly the stored paths ahead of its
  // position and the ones of its row that it has taken.
  logic [Sorters-1:0][Segments-1:0][Depth-1:0] expected_fetched;

  always_comb begin
    for (int b = 0; b < Sorters; b++) begin
      for (int s = 0; s < Segments; s++) begin
        for (int i = 0; i < Depth; i++) begin
          expected_fetched[b][s][i] = stored[b][s][i] && (ahead[b][s][i] ||
              ((s == int'(seg)) && (i == int'(index)) && u_walk.taken_q[b]));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && active) begin
      assert (fetched_q == expected_fetched);
      assert (32'(fetched_count_q) == $countones(fetched_q));
      assert (u_walk.k_q == k_q);
      assert (u_walk.issued_q == KW'(fetched_count_q));
      assert (u_walk.issued_q < k_q);
      assert (32'(seg) < Segments);
      for (int b = 0; b < Sorters; b++) begin
        assert (u_walk.seg_count_q[b] == count_i[b][seg_index]);
        assert (!u_walk.taken_q[b] || (u_walk.seg_count_q[b] > CountW'(index)));
      end
      assert (u_walk.row != '0);
    end
  end

endmodule
