// Checker of the job queue against the payload of every push.
module pra_jobq_sva #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type job_t = pra_pkg::pra_job_t,
    parameter type jobq_view_t = pra_pkg::pra_jobq_view_t,
    localparam int unsigned Depth = Cfg.job_queue_depth,
    localparam int unsigned LevelW = $clog2(pra_pkg::JobQueueDepth + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           push_i,
    input job_t                           push_job_i,
    input logic                           full_i,
    input logic       [pra_pkg::SeqW-1:0] next_seq_i,
    input logic       [       LevelW-1:0] level_i,
    input logic       [       LevelW-1:0] pop_i,
    input jobq_view_t                     view_i
);

  import pra_pkg::*;

  localparam int unsigned Seqs = 1 << SeqW;

  logic sva_off;
  logic push_ok;

  assign sva_off = !rst_ni;
  assign push_ok = push_i && !full_i;

  // REFERENCE QUEUE
  // Payloads by sequence number, with pushes and pops counted mod Seqs
  job_t pushed_job_q[Seqs];
  job_t push_record;
  logic [SeqW-1:0] pushed_q;
  logic [SeqW-1:0] popped_q;
  int unsigned count_q;

  always_comb begin
    push_record = push_job_i;
    push_record.seq = pushed_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
      count_q  <= 0;
    end else begin
      pushed_q <= pushed_q + SeqW'(push_ok);
      popped_q <= popped_q + SeqW'(pop_i);
      count_q  <= count_q + 32'(push_ok) - 32'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_ok) begin
      pushed_job_q[pushed_q] <= push_record;
    end
  end

  // ASSERTIONS
  level_is_count_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(level_i) == count_q)
  else $error("pra_jobq: level %0d after %0d jobs kept", level_i, count_q);

  full_at_depth_a :
  assert property (@(posedge clk_i) disable iff (sva_off) full_i == (32'(level_i) == Depth))
  else $error("pra_jobq: full %0b at level %0d", full_i, level_i);

  next_seq_counts_pushes_a :
  assert property (@(posedge clk_i) disable iff (sva_off) next_seq_i == pushed_q)
  else $error("pra_jobq: next sequence %0d after %0d pushes", next_seq_i, pushed_q);

  for (genvar i = 0; i < JobQueueDepth; i++) begin : gen_entry
    entry_seq_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        view_i.valid[i] |-> view_i.job[i].seq == popped_q + SeqW'(i))
    else $error("pra_jobq: entry %0d holds sequence %0d", i, view_i.job[i].seq);

    entry_payload_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        view_i.valid[i] |-> view_i.job[i] == pushed_job_q[popped_q+SeqW'(i)])
    else
      $error(
          "pra_jobq: entry %0d does not hold the job pushed with sequence %0d",
          i,
          popped_q + SeqW'(i)
      );
  end

  queue_full_c :
  cover property (@(posedge clk_i) disable iff (sva_off) full_i);

endmodule
