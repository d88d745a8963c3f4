// Survivor fetch of a depth stage from the previous stage's sorters.
module pra_fetch #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type path_t = pra_pkg::pra_path_t,
    parameter type surv_t = pra_pkg::pra_surv_t,
    localparam int unsigned Sorters = Cfg.ps_blocks,
    localparam int unsigned Segments = Cfg.max_segments,
    localparam int unsigned CountW = $clog2(Cfg.bank_depth + 1),
    localparam int unsigned AddrW = $clog2(Cfg.bank_depth)
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic                                                          start_valid_i,
    output logic                                                          start_ready_o,
    input  logic                                                          start_bank_i,
    input  logic  [pra_pkg::StageCtxW-1:0]                                start_vid_i,
    input  logic  [       pra_pkg::KW-1:0]                                start_k_i,
    input  logic                                                          start_best_only_i,
    output logic                                                          surv_valid_o,
    input  logic                                                          surv_ready_i,
    output surv_t                                                         surv_o,
    output logic                                                          best_valid_o,
    output path_t                                                         best_o,
    input  logic                                                          release_valid_i,
    input  logic                                                          release_bank_i,
    input  logic  [           Sorters-1:0][1:0]                           bank_readable_i,
    input  logic  [           Sorters-1:0][1:0][Segments-1:0][CountW-1:0] seg_count_i,
    output logic  [           Sorters-1:0]                                rd_req_o,
    output logic                                                          rd_bank_o,
    output logic  [  pra_pkg::SegIdxW-1:0]                                rd_seg_o,
    output logic  [             AddrW-1:0]                                rd_index_o,
    input  path_t [           Sorters-1:0]                                rd_data_i,
    output logic                                                          release_valid_o,
    output logic                                                          release_bank_o
);

  import pra_pkg::*;

  localparam int unsigned SorterIdxW = (Sorters > 1) ? $clog2(Sorters) : 1;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);

  typedef enum logic [1:0] {
    FetchIdle  = 2'd0,
    FetchWait  = 2'd1,
    FetchWalk  = 2'd2,
    FetchDrain = 2'd3
  } fetch_state_e;

  typedef struct packed {
    path_t path;
    logic  last;
  } entry_t;

  // RESET RELEASE
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ATTEMPT STATE
  fetch_state_e state_q;
  logic bank_q;
  logic [pra_pkg::StageCtxW-1:0] vid_q;
  logic [KW-1:0] k_q;
  logic best_only_q;

  logic start_take;
  assign start_ready_o = live_q && (state_q == FetchIdle);
  assign start_take = start_valid_i && start_ready_o;

  // Bank counts of the attempt, stable while the bank is closed
  logic [Sorters-1:0][Segments-1:0][CountW-1:0] count;
  logic all_readable;

  always_comb begin
    all_readable = 1'b1;
    for (int b = 0; b < Sorters; b++) begin
      count[b] = seg_count_i[b][bank_q];
      all_readable = all_readable && bank_readable_i[b][bank_q];
    end
  end

  // WALKER
  logic walk_start;
  logic walk_advance;
  logic walk_active;
  logic walk_empty;
  logic [0:0][SorterIdxW-1:0] walk_lane_sorter;
  logic [0:0] walk_lane_valid;
  logic [SegIdxW-1:0] walk_seg;
  logic [AddrW-1:0] walk_index;
  logic walk_last;

  assign walk_start = (state_q == FetchWait) && !best_only_q && all_readable;

  pra_asort_walk #(
      .Cfg  (Cfg),
      .Lanes(1)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (walk_start),
      .k_i          (k_q),
      .count_i      (count),
      .advance_i    (walk_advance),
      .active_o     (walk_active),
      .empty_o      (walk_empty),
      .lane_sorter_o(walk_lane_sorter),
      .lane_valid_o (walk_lane_valid),
      .seg_o        (walk_seg),
      .index_o      (walk_index),
      .last_o       (walk_last)
  );

  // READ REQUEST AND RETURN
  logic req_valid_q;
  logic req_last_q;
  logic [SorterIdxW-1:0] req_sorter_q;
  logic data_valid_q;
  logic data_last_q;
  logic [SorterIdxW-1:0] data_sorter_q;

  // FIFO
  // Four entries cover the request and data registers, so the read issue
  // looks only at registered counts and never at surv_ready_i.
  logic [FifoCountW-1:0] fifo_level;
  logic fifo_empty;
  logic fifo_push;
  logic fifo_pop;
  entry_t fifo_in;
  entry_t fifo_head;
  logic best_push;

  assign walk_advance = (32'(fifo_level) + 32'(req_valid_q) + 32'(data_valid_q)) < FifoDepth;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q  <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      req_valid_q  <= walk_lane_valid[0];
      data_valid_q <= req_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_lane_valid[0]) begin
      req_last_q <= walk_last;
      req_sorter_q <= walk_lane_sorter[0];
      rd_seg_o <= walk_seg;
      rd_index_o <= walk_index;
    end
    if (req_valid_q) begin
      data_last_q   <= req_last_q;
      data_sorter_q <= req_sorter_q;
    end
  end

  always_comb begin
    rd_req_o = '0;
    if (req_valid_q) begin
      rd_req_o[req_sorter_q] = 1'b1;
    end
  end

  assign rd_bank_o = bank_q;

  // Best-only mode pushes the kept survivor instead of a read.
  assign best_push = (state_q == FetchWait) && best_only_q;
  assign fifo_push = data_valid_q || best_push;
  assign fifo_pop  = surv_valid_o && surv_ready_i;

  always_comb begin
    if (best_push) begin
      fifo_in.path = best_o;
      fifo_in.last = 1'b1;
    end else begin
      fifo_in.path = rd_data_i[data_sorter_q];
      fifo_in.last = data_last_q;
    end
  end

  pra_fifo #(
      .data_t(entry_t),
      .Depth (FifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fifo_push),
      .data_i (fifo_in),
      .pop_i  (fifo_pop),
      .data_o (fifo_head),
      .empty_o(fifo_empty),
      .full_o (),
      .level_o(fifo_level)
  );

  assign surv_valid_o = !fifo_empty;
  assign surv_o.path  = fifo_head.path;
  assign surv_o.last  = fifo_head.last;
  assign surv_o.vid   = vid_q;

  // ATTEMPT SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FetchIdle;
      bank_q <= 1'b0;
      vid_q <= '0;
      k_q <= '0;
      best_only_q <= 1'b0;
    end else begin
      unique case (state_q)
        FetchIdle: begin
          if (start_take) begin
            state_q <= FetchWait;
            bank_q <= start_bank_i;
            vid_q <= start_vid_i;
            k_q <= start_k_i;
            best_only_q <= start_best_only_i;
          end
        end
        FetchWait: begin
          if (best_only_q) begin
            state_q <= FetchDrain;
          end else if (all_readable) begin
            state_q <= FetchWalk;
          end
        end
        FetchWalk: begin
          if (!walk_active) begin
            state_q <= FetchDrain;
          end
        end
        default: begin
          if (!req_valid_q && !data_valid_q && fifo_empty) begin
            state_q <= FetchIdle;
          end
        end
      endcase
    end
  end

  // BEST FETCHED SURVIVOR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_valid_o <= 1'b0;
    end else if (start_take && !start_best_only_i) begin
      best_valid_o <= 1'b0;
    end else if (fifo_pop && !best_only_q) begin
      best_valid_o <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop && !best_only_q && (!best_valid_o || (surv_o.path.metric < best_o.metric))) begin
      best_o <= surv_o.path;
    end
  end

  // RELEASE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_o <= 1'b0;
      release_bank_o  <= 1'b0;
    end else begin
      release_valid_o <= release_valid_i;
      if (release_valid_i) begin
        release_bank_o <= release_bank_i;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // Read order of the attempt as {segment, entry, sorter}
  localparam int unsigned KeyW = SegIdxW + AddrW + SorterIdxW;
  logic [KeyW-1:0] last_key_q;
  logic key_valid_q;
  logic [KeyW-1:0] pick_key;

  assign pick_key = {walk_seg, walk_index, walk_lane_sorter[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
      last_key_q  <= '0;
    end else if (walk_start) begin
      key_valid_q <= 1'b0;
    end else if (walk_lane_valid[0]) begin
      key_valid_q <= 1'b1;
      last_key_q  <= pick_key;
    end
  end

  fetch_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      walk_lane_valid[0] && key_valid_q |-> (pick_key > last_key_q))
  else $error("pra_fetch: path fetched out of order or twice");

  fetch_nonempty_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !walk_empty)
  else $error("pra_fetch: attempt started on an empty bank");

  surv_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      surv_valid_o && !surv_ready_i |=> surv_valid_o && $stable(
      surv_o
  ))
  else $error("pra_fetch: survivor changed while stalled");

  start_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      start_valid_i && !start_ready_o |=> start_valid_i &&
      $stable(
      {start_bank_i, start_vid_i, start_k_i, start_best_only_i}
  ))
  else $error("pra_fetch: start changed while held");

  best_only_has_best_a :
  assert property (@(posedge clk_i) disable iff (sva_off) best_push |-> best_valid_o)
  else $error("pra_fetch: best-only attempt without a fetched survivor");

  no_ready_in_reset_a :
  assert property (@(posedge clk_i) !live_q |-> !start_ready_o)
  else $error("pra_fetch: ready in the first cycle after reset");
`endif

endmodule
