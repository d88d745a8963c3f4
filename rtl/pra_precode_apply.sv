// Applies the weights of a group to its REs and drives the downlink stream.
module pra_precode_apply #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type axis_req_t = pra_pkg::pra_axis_dl_req_t,
    parameter type axis_rsp_t = pra_pkg::pra_axis_rsp_t,
    localparam int unsigned Lanes = pra_pkg::ant_lanes(Cfg),
    localparam int unsigned Blocks = pra_pkg::ant_blocks(Cfg),
    localparam int unsigned Layers = Cfg.max_layers
) (
    input logic clk_i,
    input logic rst_ni,

    // Group whose weights are ready
    input  logic                          group_valid_i,
    output logic                          group_done_o,
    input  logic [   pra_pkg::LayerW-1:0] n_layers_i,
    input  logic [pra_pkg::AntBlockW-1:0] last_block_i,
    input  logic [   pra_pkg::ReCntW-1:0] re_count_i,

    // Weight and symbol reads, data one cycle later
    output logic read_o,
    output logic [Blocks-1:0][pra_pkg::LayerIdxW-1:0] col_o,  // per block
    output logic [pra_pkg::ReIdxW-1:0] re_o,
    input pra_pkg::pra_cplx_w_t [Blocks-1:0][Lanes-1:0] w_data_i,
    input pra_pkg::pra_cplx16_t [pra_pkg::MaxLayers-1:0] x_data_i,

    // Downlink stream
    output axis_req_t dl_req_o,
    input  axis_rsp_t dl_rsp_i,
    output logic      re_done_o
);

  import pra_pkg::*;

  localparam int unsigned AllLanes = Blocks * Lanes;
  localparam int unsigned ProdW = PrecodeW + SampleW;
  localparam int unsigned AccW = ProdW + 5;  // two products, eight layers
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueIdxW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam int unsigned Steps = 4;  // issue to accumulated sum

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic                 re_last;
    logic [LayerIdxW-1:0] col;
    logic [AntBlockW-1:0] last_block;
  } ctl_t;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } acc_t;

  typedef struct packed {
    pra_cplx16_t [AllLanes-1:0] lanes;
    logic                       last;
    logic [AntBlockW-1:0]       last_block;
  } entry_t;

  function automatic logic signed [SampleW-1:0] round_sat(logic signed [AccW-1:0] value);
    logic signed [AccW:0] rounded;
    rounded = (AccW + 1)'(value) + (AccW + 1)'(1 << (PrecodeWFracW - 1));
    rounded = rounded >>> PrecodeWFracW;
    if (rounded > (AccW + 1)'(16'sh7fff)) begin
      return 16'sh7fff;
    end else if (rounded < -(AccW + 1)'(17'sh0_8000)) begin
      return 16'sh8000;
    end
    return SampleW'(rounded);
  endfunction

  // ISSUE
  logic active_q;
  logic [LayerIdxW-1:0] last_col_q;
  logic [AntBlockW-1:0] last_block_q;
  logic [ReIdxW-1:0] last_re_q;
  logic [LayerIdxW-1:0] col_q;
  logic [LayerIdxW-1:0] col_d;
  logic [ReIdxW-1:0] re_q;
  logic [QueueCntW-1:0] reserved_q;  // queue entries held by REs in flight or queued
  logic issue;
  logic first_col;
  logic last_col;
  logic last_re;
  logic pop;

  assign first_col = (col_q == '0);
  assign last_col = (col_q == last_col_q);
  assign last_re = (re_q == last_re_q);
  assign issue = active_q && (!first_col || (32'(reserved_q) < QueueDepth));
  assign group_done_o = issue && last_col && last_re;

  always_comb begin
    col_d = col_q;
    if (!active_q && group_valid_i) begin
      col_d = '0;
    end else if (issue) begin
      col_d = last_col ? '0 : col_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      col_q      <= '0;
      re_q       <= '0;
      reserved_q <= '0;
    end else begin
      col_q <= col_d;
      if (!active_q && group_valid_i) begin
        active_q <= 1'b1;
        re_q     <= '0;
      end else if (issue) begin
        if (last_col) begin
          re_q <= re_q + 1'b1;
        end
        if (group_done_o) begin
          active_q <= 1'b0;
        end
      end
      reserved_q <= reserved_q + QueueCntW'(issue && first_col) - QueueCntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!active_q && group_valid_i) begin
      last_col_q   <= LayerIdxW'(n_layers_i - 1'b1);
      last_block_q <= last_block_i;
      last_re_q    <= ReIdxW'(re_count_i - 1'b1);
    end
  end

  assign read_o = issue;
  assign re_o   = re_q;

  // Each weight buffer RAM takes the column from a copy of its own, because
  // col_q also steers the issue logic and cannot drive 52 macro address pins
  // in the same cycle.
  for (genvar block = 0; block < Blocks; block++) begin : g_col
    pra_precode_copy #(
        .Width(LayerIdxW)
    ) u_col (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (col_d),
        .q_o   (col_o[block])
    );
  end

  // PIPELINE CONTROL
  ctl_t ctl_q[1:Steps];
  logic [Steps:1] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Steps-1:1], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    ctl_q[1].first      <= first_col;
    ctl_q[1].last       <= last_col;
    ctl_q[1].re_last    <= last_re;
    ctl_q[1].col        <= col_q;
    ctl_q[1].last_block <= last_block_q;
    for (int unsigned s = 2; s <= Steps; s++) begin
      ctl_q[s].first      <= ctl_q[s-1].first;
      ctl_q[s].last       <= ctl_q[s-1].last;
      ctl_q[s].re_last    <= ctl_q[s-1].re_last;
      ctl_q[s].col        <= ctl_q[s-1].col;
      ctl_q[s].last_block <= ctl_q[s-1].last_block;
    end
  end

  // OPERANDS
  pra_cplx16_t x_q;
  pra_cplx_w_t [AllLanes-1:0] w_q;

  always_ff @(posedge clk_i) begin
    x_q <= x_data_i[ctl_q[1].col];
    for (int unsigned block = 0; block < Blocks; block++) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        w_q[block*Lanes+lane] <= w_data_i[block][lane];
      end
    end
  end

  // LANES
  acc_t [AllLanes-1:0] acc_q;

  for (genvar lane = 0; lane < AllLanes; lane++) begin : gen_lane
    pra_precode_lane u_lane (
        .clk_i      (clk_i),
        .w_i        (w_q[lane]),
        .x_i        (x_q),
        .acc_valid_i(valid_q[3]),
        .acc_first_i(ctl_q[3].first),
        .acc_re_o   (acc_q[lane].re),
        .acc_im_o   (acc_q[lane].im)
    );
  end

  // OUTPUT QUEUE
  // An RE reserves its queue entry when its first layer issues. The queue
  // cannot overflow, and a stalled stream holds only the issue.
  entry_t [QueueDepth-1:0] queue_q;
  logic [QueueIdxW-1:0] write_ptr_q;
  logic [QueueIdxW-1:0] read_ptr_q;
  logic [QueueCntW-1:0] count_q;
  logic [AntBlockW-1:0] beat_q;
  logic push;
  logic take;
  entry_t head;

  assign push = valid_q[Steps] && ctl_q[Steps].last;

  // The queue is a packed array with per-entry selects. As an unpacked
  // array it is inferred as a memory, and the flow's memory mocking then
  // fails on it.
  always_comb begin
    head = queue_q[0];
    for (int unsigned entry = 1; entry < QueueDepth; entry++) begin
      if (read_ptr_q == QueueIdxW'(entry)) begin
        head = queue_q[entry];
      end
    end
  end
  assign take = (count_q != '0) && dl_rsp_i.tready;
  assign pop = take && (beat_q == head.last_block);
  assign re_done_o = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      beat_q      <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
        beat_q     <= '0;
      end else if (take) begin
        beat_q <= beat_q + 1'b1;
      end
      count_q <= count_q + QueueCntW'(push) - QueueCntW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
      if (push && (write_ptr_q == QueueIdxW'(entry))) begin
        for (int unsigned lane = 0; lane < AllLanes; lane++) begin
          queue_q[entry].lanes[lane].re <= round_sat(acc_q[lane].re);
          queue_q[entry].lanes[lane].im <= round_sat(acc_q[lane].im);
        end
        queue_q[entry].last <= ctl_q[Steps].re_last;
        queue_q[entry].last_block <= ctl_q[Steps].last_block;
      end
    end
  end

  always_comb begin
    dl_req_o = '0;
    dl_req_o.tvalid = (count_q != '0);
    dl_req_o.tdata = DlDataW'(head.lanes[0+:Lanes]);
    for (int unsigned block = 1; block < Blocks; block++) begin
      if (beat_q == AntBlockW'(block)) begin
        dl_req_o.tdata = DlDataW'(head.lanes[block*Lanes+:Lanes]);
      end
    end
    // The queue entries have no reset, so TLAST is gated with TVALID to keep
    // it known from reset to the first RE.
    dl_req_o.tlast = (count_q != '0) && head.last && (beat_q == head.last_block);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  stream_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      dl_req_o.tvalid && !dl_rsp_i.tready |=> dl_req_o.tvalid && $stable(
      dl_req_o.tdata
  ) && $stable(
      dl_req_o.tlast
  ))
  else $error("pra_precode_apply: stream beat changed while stalled");

  queue_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      push |-> (32'(count_q) < QueueDepth) || pop)
  else $error("pra_precode_apply: output queue overflow");

  reserve_covers_queue_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (count_q <= reserved_q) && (32'(reserved_q) <= QueueDepth))
  else $error("pra_precode_apply: reservation count %0d below queue %0d", reserved_q, count_q);

  column_copy_a :
  assert property (@(posedge clk_i) disable iff (sva_off) col_o == {Blocks{col_q}})
  else $error("pra_precode_apply: weight buffer lost its copy of the column");

  group_shape_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      !active_q && group_valid_i |-> (n_layers_i != '0) && (32'(n_layers_i) <= Layers) &&
      (re_count_i != '0) && (32'(last_block_i) < Blocks))
  else $error("pra_precode_apply: group with %0d layers and %0d REs", n_layers_i, re_count_i);
`endif

endmodule
