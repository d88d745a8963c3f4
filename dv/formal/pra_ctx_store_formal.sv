// Formal harness of the context store with two engines and two slots.
module pra_ctx_store_formal (
    input logic                                                            clk_i,
    input logic                                                            rst_ni,
    input logic                                                            enable_i,
    input logic                                                            load_valid_i,
    input pra_pkg::pra_ctx_grp_t                                           load_grp_i,
    input logic                  [pra_pkg::ReCntW-1:0]                     load_count_i,
    input logic                  [                1:0]                     release_valid_i,
    input logic                  [                1:0][pra_pkg::SlotW-1:0] release_slot_i,
    input logic                  [                9:0]                     req_valid_i,
    input pra_pkg::pra_ctx_req_t [                9:0]                     req_i
);

  import pra_pkg::*;

  localparam int unsigned Engines = 2;
  localparam int unsigned Slots = 2;
  localparam int unsigned NumReq = Engines * 5;
  localparam int unsigned ReadLatency = 2;

  localparam pra_cfg_t Cfg = '{
      variant: VariantInline,
      max_rx: 16,
      num_engines: Engines,
      max_layers: 2,
      max_k: 4,
      bank_depth: 4,
      max_segments: 2,
      ps_blocks: 1,
      psk_per_ps: 1,
      mac_lanes: 4,
      ctx_slots: Slots,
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
  pra_ctx_req_t req[NumReq];
  pra_cplx_l_t [MaxLayers-1:0][MaxLayers-1:0] load_l;
  logic load_ready;
  logic [SlotW-1:0] load_slot;
  logic [NumReq-1:0] req_ready;
  logic [NumReq-1:0] rsp_valid;

  always_comb begin
    for (int r = 0; r < NumReq; r++) begin
      req[r] = req_i[r];
    end
  end

  assign load_l = '0;

  pra_ctx_store #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .load_valid_i   (load_valid_i),
      .load_grp_i     (load_grp_i),
      .load_l_i       (load_l),
      .load_count_i   (load_count_i),
      .load_ready_o   (load_ready),
      .load_slot_o    (load_slot),
      .stall_o        (),
      .release_valid_i(release_valid_i),
      .release_slot_i (release_slot_i),
      .req_valid_i    (req_valid_i),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          ()
  );

  // Reset in the first step, because the flops start from any value
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // REFERENCE COUNTS
  // Loads minus releases per slot, from the ports alone
  logic [Slots-1:0][ReCntW-1:0] owned_q;
  logic [Slots-1:0][ReCntW-1:0] released;
  logic [ReadLatency-1:0][NumReq-1:0] granted_q;
  logic [ReCntW-1:0] held_count_q;
  logic [LayerW-1:0] held_layers_q;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      released[s] = '0;
      for (int e = 0; e < Engines; e++) begin
        if (enable_i && release_valid_i[e] && (32'(release_slot_i[e]) == s)) begin
          released[s] = released[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      granted_q <= '0;
      held_count_q <= '0;
      held_layers_q <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        owned_q[s] <= owned_q[s] - released[s]
            + ((load_ready && (32'(load_slot) == s)) ? load_count_i : '0);
      end
      granted_q <= {granted_q[ReadLatency-2:0], req_ready};
      held_count_q <= load_count_i;
      held_layers_q <= load_grp_i.job.n_layers;
    end
  end

  // ENGINE AND LOADER CONTRACT
  always_comb begin
    assume (!first_q || !rst_ni);
    for (int e = 0; e < Engines; e++) begin
      assume (32'(release_slot_i[e]) < Slots);
    end
    for (int s = 0; s < Slots; s++) begin
      assume (released[s] <= owned_q[s]);
    end
    assume ((load_count_i != '0) && (32'(load_count_i) <= MaxGroupSize));
    assume ((load_grp_i.job.n_layers != '0) && (32'(load_grp_i.job.n_layers) <= Cfg.max_layers));
    for (int r = 0; r < NumReq; r++) begin
      assume ((32'(req_i[r].slot) < Slots) && (32'(req_i[r].depth) < Cfg.max_layers));
    end
    if (u_ctx.loading_q) begin
      assume (load_valid_i && (load_count_i == held_count_q)
          && (load_grp_i.job.n_layers == held_layers_q));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      // Only a free slot is written
      load_free_slot_a : assert (!u_ctx.load_row || (owned_q[u_ctx.row_slot] == '0));

      for (int s = 0; s < Slots; s++) begin
        assert (u_ctx.count_q[s] == owned_q[s]);
      end

      // Response two cycles after the grant
      rsp_latency_a : assert (rsp_valid == granted_q[ReadLatency-1]);
    end
  end

endmodule
