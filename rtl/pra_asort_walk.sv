// Walker that issues sorter reads in the segment-major, round-robin fetch order.
module pra_asort_walk #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter int unsigned Lanes = 1,
    localparam int unsigned Sorters = Cfg.ps_blocks,
    localparam int unsigned Segments = Cfg.max_segments,
    localparam int unsigned CountW = $clog2(Cfg.bank_depth + 1),
    localparam int unsigned AddrW = $clog2(Cfg.bank_depth),
    localparam int unsigned SorterIdxW = (Sorters > 1) ? $clog2(Sorters) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [pra_pkg::KW-1:0] k_i,
    input logic [Sorters-1:0][Segments-1:0][CountW-1:0] count_i,  // stable while active
    input logic advance_i,
    output logic active_o,
    output logic empty_o,  // start found no path
    output logic [Lanes-1:0][SorterIdxW-1:0] lane_sorter_o,
    output logic [Lanes-1:0] lane_valid_o,
    output logic [pra_pkg::SegIdxW-1:0] seg_o,
    output logic [AddrW-1:0] index_o,
    output logic last_o
);

  import pra_pkg::*;

  // STATE
  logic active_q;
  logic [SegIdxW-1:0] seg_q;
  logic [AddrW-1:0] index_q;
  logic [Sorters-1:0] taken_q;
  logic [Sorters-1:0][CountW-1:0] seg_count_q;
  logic [KW-1:0] k_q;
  logic [KW-1:0] issued_q;

  // NON-EMPTY SEGMENTS
  logic [Segments-1:0] seg_busy;

  always_comb begin
    seg_busy = '0;
    for (int s = 0; s < Segments; s++) begin
      for (int b = 0; b < Sorters; b++) begin
        if (count_i[b][s] != '0) begin
          seg_busy[s] = 1'b1;
        end
      end
    end
  end

  // First non-empty segment at or above a given one
  function automatic logic [SegIdxW:0] next_busy(logic [Segments-1:0] busy, int unsigned from);
    logic [SegIdxW:0] found;
    found = '1;
    for (int s = Segments - 1; s >= 0; s--) begin
      if (busy[s] && (s >= from)) begin
        found = {1'b0, SegIdxW'(s)};
      end
    end
    return found;
  endfunction

  // ROW PICKS
  logic [Sorters-1:0] row;
  logic [Sorters-1:0] picks;
  logic [Sorters-1:0] remain;
  logic [Lanes-1:0][SorterIdxW-1:0] lane_sorter;
  logic [Lanes-1:0] lane_valid;
  logic [KW-1:0] pick_count;
  logic [KW-1:0] issued_next;
  logic [KW-1:0] room;
  logic found;

  always_comb begin
    for (int b = 0; b < Sorters; b++) begin
      row[b] = (seg_count_q[b] > CountW'(index_q)) && !taken_q[b];
    end
    room = k_q - issued_q;
    picks = '0;
    lane_sorter = '0;
    lane_valid = '0;
    pick_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      found = 1'b0;
      for (int b = Sorters - 1; b >= 0; b--) begin
        if (row[b] && !picks[b]) begin
          lane_sorter[lane] = SorterIdxW'(b);
          found = 1'b1;
        end
      end
      lane_valid[lane] = found && (pick_count < room);
      if (lane_valid[lane]) begin
        picks[lane_sorter[lane]] = 1'b1;
        pick_count = pick_count + 1'b1;
      end
    end
    remain = row & ~picks;
    issued_next = issued_q + pick_count;
  end

  // NEXT POSITION
  logic next_row_busy;
  logic [SegIdxW:0] next_seg;
  logic walk_end;

  always_comb begin
    next_row_busy = 1'b0;
    for (int b = 0; b < Sorters; b++) begin
      if (seg_count_q[b] > CountW'(index_q) + CountW'(1)) begin
        next_row_busy = 1'b1;
      end
    end
    next_seg = next_busy(seg_busy, 32'(seg_q) + 1);
    walk_end = (issued_next == k_q) || ((remain == '0) && !next_row_busy && next_seg[SegIdxW]);
  end

  // START
  logic [SegIdxW:0] first_seg;
  assign first_seg = next_busy(seg_busy, 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      seg_q <= '0;
      index_q <= '0;
      taken_q <= '0;
      issued_q <= '0;
      k_q <= '0;
    end else if (start_i) begin
      active_q <= !first_seg[SegIdxW] && (k_i != '0);
      seg_q <= first_seg[SegIdxW-1:0];
      index_q <= '0;
      taken_q <= '0;
      issued_q <= '0;
      k_q <= k_i;
    end else if (active_q && advance_i) begin
      issued_q <= issued_next;
      if (walk_end) begin
        active_q <= 1'b0;
      end else if (remain != '0) begin
        taken_q <= taken_q | picks;
      end else if (next_row_busy) begin
        index_q <= index_q + 1'b1;
        taken_q <= '0;
      end else begin
        seg_q   <= next_seg[SegIdxW-1:0];
        index_q <= '0;
        taken_q <= '0;
      end
    end
  end

  // Segment counts of the walk position, loaded on entry to a segment
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int b = 0; b < Sorters; b++) begin
        seg_count_q[b] <= count_i[b][first_seg[SegIdxW-1:0]];
      end
    end else if (active_q && advance_i && !walk_end && (remain == '0) && !next_row_busy) begin
      for (int b = 0; b < Sorters; b++) begin
        seg_count_q[b] <= count_i[b][next_seg[SegIdxW-1:0]];
      end
    end
  end

  // OUTPUTS
  logic issue;
  assign issue = active_q && advance_i;

  assign active_o = active_q;
  assign empty_o = start_i && (first_seg[SegIdxW] || (k_i == '0));
  assign lane_sorter_o = lane_sorter;
  assign lane_valid_o = issue ? lane_valid : '0;
  assign seg_o = seg_q;
  assign index_o = index_q;
  assign last_o = issue && walk_end;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  function automatic logic [Sorters-1:0] row_stored(
      logic [Sorters-1:0][Segments-1:0][CountW-1:0] counts, logic [SegIdxW-1:0] seg,
      logic [AddrW-1:0] index);
    logic [Sorters-1:0] stored;
    for (int b = 0; b < Sorters; b++) begin
      stored[b] = counts[b][seg] > CountW'(index);
    end
    return stored;
  endfunction

  // An active walk always points at a row with an unread path.
  row_not_empty_a :
  assert property (@(posedge clk_i) disable iff (sva_off) active_q |-> (row != '0))
  else $error("pra_asort_walk: active on an empty row");

  start_idle_a :
  assert property (@(posedge clk_i) disable iff (sva_off) start_i |-> !active_q)
  else $error("pra_asort_walk: start while active");

  within_k_a :
  assert property (@(posedge clk_i) disable iff (sva_off) active_q |-> (issued_q < k_q))
  else $error("pra_asort_walk: more than K reads");

  // Fetch order. The walk keeps the row of its last read and the sorters
  // read in it. A read in a new row needs every stored path of the old row
  // read and nothing stored between the two rows, so each stored path is read
  // once and segments are taken in order.
  logic sva_started_q;
  logic [SegIdxW-1:0] sva_seg_q;
  logic [AddrW-1:0] sva_index_q;
  logic [Sorters-1:0] sva_row_q;
  logic [KW-1:0] sva_reads_q;
  logic [KW-1:0] sva_reads;
  logic [Sorters-1:0] sva_picks;
  logic [Sorters-1:0] sva_old_row;
  logic sva_same_row;
  logic sva_gap_empty;
  int unsigned sva_stored;

  always_comb begin
    sva_picks = '0;
    sva_reads = sva_reads_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_valid_o[lane]) begin
        sva_picks[lane_sorter_o[lane]] = 1'b1;
        sva_reads = sva_reads + 1'b1;
      end
    end
    sva_same_row  = sva_started_q && (seg_q == sva_seg_q) && (index_q == sva_index_q);

    // Gap between the last row and this one. Counts fill rows from index
    // 0, so a segment ends at the first row that no sorter reaches.
    sva_gap_empty = 1'b1;
    for (int b = 0; b < Sorters; b++) begin
      sva_old_row[b] = sva_started_q && (count_i[b][sva_seg_q] > CountW'(sva_index_q));
      if (sva_started_q && (seg_q != sva_seg_q) &&
          (count_i[b][sva_seg_q] > CountW'(sva_index_q) + CountW'(1))) begin
        sva_gap_empty = 1'b0;
      end
      for (int s = 0; s < Segments; s++) begin
        if ((count_i[b][s] != '0) && (s < int'(seg_q)) &&
            (!sva_started_q || (s > int'(sva_seg_q)))) begin
          sva_gap_empty = 1'b0;
        end
      end
    end
    if (sva_started_q && (seg_q == sva_seg_q)) begin
      sva_gap_empty = sva_gap_empty && (index_q == sva_index_q + 1'b1);
    end else begin
      sva_gap_empty = sva_gap_empty && (index_q == '0);
    end

    sva_stored = 0;
    for (int b = 0; b < Sorters; b++) begin
      for (int s = 0; s < Segments; s++) begin
        sva_stored += 32'(count_i[b][s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_started_q <= 1'b0;
      sva_seg_q <= '0;
      sva_index_q <= '0;
      sva_row_q <= '0;
      sva_reads_q <= '0;
    end else if (start_i) begin
      sva_started_q <= 1'b0;
      sva_row_q <= '0;
      sva_reads_q <= '0;
    end else if (lane_valid_o != '0) begin
      sva_started_q <= 1'b1;
      sva_seg_q <= seg_q;
      sva_index_q <= index_q;
      sva_row_q <= (sva_same_row ? sva_row_q : '0) | sva_picks;
      sva_reads_q <= sva_reads;
    end
  end

  read_stored_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      lane_valid_o != '0 |-> (sva_picks & ~row_stored(
      count_i, seg_q, index_q
  )) == '0)
  else $error("pra_asort_walk: read of an empty entry");

  read_once_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      lane_valid_o != '0 && sva_same_row |-> (sva_picks & sva_row_q) == '0)
  else $error("pra_asort_walk: path read twice");

  read_in_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      lane_valid_o != '0 && !sva_same_row |-> sva_row_q == sva_old_row && sva_gap_empty)
  else $error("pra_asort_walk: row left before all its paths were read");

  read_all_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      last_o |-> 32'(sva_reads) == ((32'(k_q) < sva_stored) ? 32'(k_q) : sva_stored))
  else $error("pra_asort_walk: %0d reads at the end of the walk", sva_reads);
`endif

endmodule
