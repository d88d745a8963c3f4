// Job queue in flops with the head at entry 0 and a multi-entry pop.
module pra_jobq #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type job_t = pra_pkg::pra_job_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    localparam int unsigned Depth = Cfg.job_queue_depth,
    localparam int unsigned LevelW = $clog2(pra_pkg::JobQueueDepth + 1)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           push_i,
    input  job_t                           push_job_i,  // seq is replaced
    output logic                           full_o,
    output logic       [pra_pkg::SeqW-1:0] next_seq_o,
    output logic       [       LevelW-1:0] level_o,
    input  logic       [       LevelW-1:0] pop_i,
    output jobq_view_t                     view_o
);

  import pra_pkg::*;

  // STATE
  job_t [JobQueueDepth-1:0] job_q;
  logic [JobQueueDepth-1:0] valid_q;
  logic [LevelW-1:0] level_q;
  logic [SeqW-1:0] next_seq_q;
  logic push_ok;
  logic [LevelW-1:0] level_after_pop;

  assign full_o = (32'(level_q) >= Depth);
  assign push_ok = push_i && !full_o;
  assign level_after_pop = level_q - pop_i;

  // SHIFT AND APPEND
  // Entries at or above the level are don't-care, so the shift fills them
  // with whatever lies above and only the valid bits need a clean fill.
  job_t [JobQueueDepth-1:0] job_d;
  logic [JobQueueDepth-1:0] valid_d;

  always_comb begin
    for (int i = 0; i < JobQueueDepth; i++) begin
      job_d[i]   = job_q[i];
      valid_d[i] = 1'b0;
      for (int p = 0; p <= JobQueueDepth; p++) begin
        if ((32'(pop_i) == p) && (i + p < JobQueueDepth)) begin
          job_d[i] = job_q[i+p];
        end
      end
      if (32'(i) < 32'(level_after_pop)) begin
        valid_d[i] = 1'b1;
      end
      if (push_ok && (32'(i) == 32'(level_after_pop))) begin
        job_d[i] = push_job_i;
        job_d[i].seq = next_seq_q;
        valid_d[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      level_q <= '0;
      next_seq_q <= '0;
    end else begin
      valid_q <= valid_d;
      level_q <= level_after_pop + LevelW'(push_ok);
      if (push_ok) begin
        next_seq_q <= next_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    job_q <= job_d;
  end

  // OUTPUTS
  assign next_seq_o = next_seq_q;
  assign level_o = level_q;

  always_comb begin
    view_o = '0;
    view_o.valid = valid_q;
    view_o.job = job_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  pop_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) pop_i <= level_q)
  else $error("pra_jobq: pop of %0d with level %0d", pop_i, level_q);

  level_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(level_q) <= Depth)
  else $error("pra_jobq: level %0d above depth", level_q);

  valid_matches_level_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      valid_q == JobQueueDepth'((1 << level_q) - 1))
  else $error("pra_jobq: valid bits %b do not match level %0d", valid_q, level_q);

  for (genvar i = 1; i < JobQueueDepth; i++) begin : gen_seq_checks
    seq_order_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        valid_q[i] |-> job_q[i].seq == job_q[i-1].seq + 1'b1)
    else $error("pra_jobq: entry %0d out of sequence", i);
  end

  seq_tail_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      valid_q[0] |-> job_q[0].seq + SeqW'(level_q) == next_seq_q)
  else $error("pra_jobq: head sequence does not match the level");

  seq_step_a :
  assert property (@(posedge clk_i) disable iff (sva_off) push_ok |=> next_seq_q == $past(
      next_seq_q
  ) + 1'b1)
  else $error("pra_jobq: sequence number did not advance on a push");
`endif

endmodule
