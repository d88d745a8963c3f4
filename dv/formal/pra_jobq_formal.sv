// Formal harness of the job queue with three entries.
module pra_jobq_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [3:0] push_data_i,
    input logic [3:0] pop_i
);

  import pra_pkg::*;

  localparam int unsigned Depth = 3;
  localparam int unsigned Seqs = 1 << SeqW;

  localparam pra_cfg_t Cfg = '{
      variant: VariantInline,
      max_rx: 16,
      num_engines: 2,
      max_layers: 2,
      max_k: 4,
      bank_depth: 4,
      max_segments: 2,
      ps_blocks: 1,
      psk_per_ps: 1,
      mac_lanes: 4,
      ctx_slots: 2,
      job_queue_depth: Depth,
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

  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [3:0]      data;
  } job_t;

  typedef struct packed {
    logic [JobQueueDepth-1:0] valid;
    job_t [JobQueueDepth-1:0] job;
  } view_t;

  // DUT
  job_t push_job;
  logic full;
  logic [SeqW-1:0] next_seq;
  logic [3:0] level;
  view_t view;

  assign push_job = '{seq: '0, data: push_data_i};

  pra_jobq #(
      .Cfg        (Cfg),
      .job_t      (job_t),
      .jobq_view_t(view_t)
  ) u_jobq (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .push_i    (push_i),
      .push_job_i(push_job),
      .full_o    (full),
      .next_seq_o(next_seq),
      .level_o   (level),
      .pop_i     (pop_i),
      .view_o    (view)
  );

  // Reset in the first step, because the flops start from any value
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // FRAMER CONTRACT
  always_comb begin
    assume (!first_q || !rst_ni);
    assume (pop_i <= level);
  end

  // REFERENCE QUEUE
  // Payloads by sequence number, with counts of pushes and pops mod 16
  logic [Seqs-1:0][3:0] data_q;
  logic [SeqW-1:0] pushed_q;
  logic [SeqW-1:0] popped_q;
  logic [3:0] count_q;
  logic push_ok;

  assign push_ok = push_i && !full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_q   <= '0;
      pushed_q <= '0;
      popped_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_ok) begin
        data_q[pushed_q] <= push_data_i;
      end
      pushed_q <= pushed_q + SeqW'(push_ok);
      popped_q <= popped_q + SeqW'(pop_i);
      count_q  <= count_q + 4'(push_ok) - pop_i;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      level_is_count_a : assert (level == count_q);
      level_in_range_a : assert (32'(level) <= Depth);
      full_at_depth_a : assert (full == (32'(level) == Depth));
      next_seq_a : assert (next_seq == pushed_q);
      seq_window_a : assert (pushed_q == popped_q + count_q);
      for (int i = 0; i < JobQueueDepth; i++) begin
        assert (view.valid[i] == (4'(i) < level));

        // Entries in push order with their own payloads
        if (4'(i) < level) begin
          assert (view.job[i].seq == popped_q + SeqW'(i));
          assert (view.job[i].data == data_q[view.job[i].seq]);
        end
      end
    end
  end

endmodule
