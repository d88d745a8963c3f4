// Downlink precoder: group store, weight forming and the 64-lane apply.
module pra_precode #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type beat_t = pra_pkg::pra_beat_t,
    parameter type fact_t = pra_pkg::pra_fact_t,
    parameter type axis_req_t = pra_pkg::pra_axis_dl_req_t,
    parameter type axis_rsp_t = pra_pkg::pra_axis_rsp_t,
    parameter type event_t = pra_pkg::pra_event_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      beat_valid_i,
    output logic      beat_ready_o,
    input  beat_t     beat_i,
    input  logic      fact_valid_i,
    output logic      fact_ready_o,
    input  fact_t     fact_i,
    output axis_req_t dl_req_o,
    input  axis_rsp_t dl_rsp_i,
    output event_t    event_o
);

  import pra_pkg::*;

  localparam int unsigned Lanes = ant_lanes(Cfg);
  localparam int unsigned Blocks = ant_blocks(Cfg);
  localparam int unsigned Slots = 3;
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned SlotWords = MaxGroupSize;
  localparam int unsigned StoreDepth = Slots * SlotWords;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned ChanWords = MaxLayers * Blocks;
  localparam int unsigned ChanDepth = Slots * ChanWords;
  localparam int unsigned ChanAddrW = $clog2(ChanDepth);
  localparam int unsigned WDepth = 2 * MaxLayers;
  localparam int unsigned WAddrW = $clog2(WDepth);

  typedef pra_cplx16_t [Lanes-1:0] h_word_t;
  typedef pra_cplx16_t [MaxLayers-1:0] x_word_t;
  typedef pra_cplx_w_t [Lanes-1:0] w_word_t;

  function automatic logic [SlotIdxW-1:0] next_slot(logic [SlotIdxW-1:0] slot);
    return (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [AntBlockW-1:0] last_block(logic [RxW-1:0] n_rx);
    logic [RxW-1:0] rx_minus_one;
    rx_minus_one = n_rx - 1'b1;
    return AntBlockW'(rx_minus_one >> $clog2(StreamLanes));
  endfunction

  // Inputs stay closed in the first cycle after reset
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // GROUP SLOTS
  logic [Slots-1:0] slot_busy_q;
  logic [Slots-1:0] slot_closed_q;
  logic [Slots-1:0] slot_formed_q;
  logic [SeqW-1:0] slot_seq_q[Slots];
  logic [RxW-1:0] slot_rx_q[Slots];
  logic [LayerW-1:0] slot_layers_q[Slots];
  logic [ReCntW-1:0] slot_re_count_q[Slots];
  logic [SlotIdxW-1:0] fill_ptr_q;
  logic fill_open_q;
  logic beat_take;
  logic fill_claim;
  logic fill_close;
  logic fill_drop;

  assign beat_ready_o = alive_q && (fill_open_q || !slot_busy_q[fill_ptr_q]);
  assign beat_take = beat_valid_i && beat_ready_o;
  assign fill_claim = beat_take && !fill_open_q;
  assign fill_close = beat_take && (beat_i.kind == BeatClose) && !beat_i.drop;
  assign fill_drop = beat_take && (beat_i.kind == BeatClose) && beat_i.drop;

  // Factor, forming and apply pointers
  logic [Slots-1:0] slot_factored_q;
  logic [SlotIdxW-1:0] fact_ptr_q;
  logic [SlotIdxW-1:0] form_ptr_q;
  logic [SlotIdxW-1:0] apply_ptr_q;
  logic form_bank_q;
  logic apply_bank_q;
  logic [1:0] bank_full_q;
  logic fact_ready_q;
  logic fact_take;
  logic form_launch;
  logic form_start_q;
  logic form_ready;
  logic form_done;
  logic form_busy_bank_q;
  logic apply_done;

  // Next state of the pointers and flags that the RAM control copies follow
  logic [Slots-1:0] slot_closed_d;
  logic [Slots-1:0] slot_factored_d;
  logic [SlotIdxW-1:0] fact_ptr_d;
  logic [SlotIdxW-1:0] form_ptr_d;
  logic fact_ready_d;
  logic apply_bank_d;

  // Factor read ahead of the launch
  logic factor_read;
  logic factor_read_q;  // read in this cycle
  logic factor_ready;

  // Every closed slot takes its factor at once into the factor store, so a
  // downlink factor never holds the factorization while the former is busy.
  // The ready flag is registered from the next state because its copies
  // enable the store writes.
  assign fact_ready_o = fact_ready_q;
  assign fact_take = fact_valid_i && fact_ready_o;

  // The factor of the forming slot is read from the cycle after it is
  // written until the launch, and the former is launched only in a cycle in
  // which the store reads it, so the store read enable comes from flops.
  // The read is repeated in every cycle of the wait because the register-file
  // macro is not known to hold its read data while its read port is idle.
  assign factor_ready = factor_read_q;
  assign factor_read = !form_launch && !slot_formed_q[form_ptr_q] &&
      (slot_factored_q[form_ptr_q] || (fact_take && (fact_ptr_q == form_ptr_q)));
  assign form_launch = form_ready && !form_start_q && factor_ready && !bank_full_q[form_bank_q];

  always_comb begin
    slot_closed_d = slot_closed_q;
    slot_factored_d = slot_factored_q;
    fact_ptr_d = fact_ptr_q;
    form_ptr_d = form_ptr_q;
    apply_bank_d = apply_bank_q;
    if (fill_close) begin
      slot_closed_d[fill_ptr_q] = 1'b1;
    end
    if (fact_take) begin
      slot_factored_d[fact_ptr_q] = 1'b1;
      fact_ptr_d = next_slot(fact_ptr_q);
    end
    if (form_launch) begin
      form_ptr_d = next_slot(form_ptr_q);
    end
    if (apply_done) begin
      slot_closed_d[apply_ptr_q] = 1'b0;
      slot_factored_d[apply_ptr_q] = 1'b0;
      apply_bank_d = !apply_bank_q;
    end
    fact_ready_d = slot_closed_d[fact_ptr_d] && !slot_factored_d[fact_ptr_d];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= '0;
      slot_closed_q <= '0;
      slot_formed_q <= '0;
      slot_factored_q <= '0;
      fact_ptr_q <= '0;
      fact_ready_q <= 1'b0;
      factor_read_q <= 1'b0;
      form_start_q <= 1'b0;
      fill_ptr_q <= '0;
      fill_open_q <= 1'b0;
      form_ptr_q <= '0;
      apply_ptr_q <= '0;
      form_bank_q <= 1'b0;
      apply_bank_q <= 1'b0;
      bank_full_q <= '0;
      form_busy_bank_q <= 1'b0;
    end else begin
      // Fill
      if (fill_claim) begin
        slot_busy_q[fill_ptr_q] <= 1'b1;
        fill_open_q <= 1'b1;
      end
      if (fill_drop) begin
        slot_busy_q[fill_ptr_q] <= 1'b0;
        fill_open_q <= 1'b0;
      end
      if (fill_close) begin
        fill_ptr_q  <= next_slot(fill_ptr_q);
        fill_open_q <= 1'b0;
      end

      // Factor
      slot_closed_q <= slot_closed_d;
      slot_factored_q <= slot_factored_d;
      fact_ptr_q <= fact_ptr_d;
      fact_ready_q <= fact_ready_d;
      factor_read_q <= factor_read;

      // Forming
      form_start_q <= form_launch;
      form_ptr_q <= form_ptr_d;
      apply_bank_q <= apply_bank_d;
      if (form_launch) begin
        slot_formed_q[form_ptr_q] <= 1'b1;
        form_bank_q <= !form_bank_q;
        form_busy_bank_q <= form_bank_q;
      end
      if (form_done) begin
        bank_full_q[form_busy_bank_q] <= 1'b1;
      end

      // Release after the last RE has been issued
      if (apply_done) begin
        slot_busy_q[apply_ptr_q] <= 1'b0;
        slot_formed_q[apply_ptr_q] <= 1'b0;
        apply_ptr_q <= next_slot(apply_ptr_q);
        bank_full_q[apply_bank_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_close) begin
      slot_seq_q[fill_ptr_q] <= beat_i.job.seq;
      slot_rx_q[fill_ptr_q] <= beat_i.job.n_rx;
      slot_layers_q[fill_ptr_q] <= beat_i.job.n_layers;
      slot_re_count_q[fill_ptr_q] <= beat_i.re_count;
    end
  end

  // CHANNEL AND SYMBOL STORES
  logic h_write;
  logic [ChanAddrW-1:0] h_write_addr;
  h_word_t h_write_data;
  logic h_read;
  logic [LayerIdxW-1:0] h_col;
  logic [AntBlockW-1:0] h_block;
  logic [SlotIdxW-1:0] form_slot_q;
  h_word_t h_data;

  // Lanes at or above n_rx are stored as zero and stay zero in B, W and
  // the output.
  always_comb begin
    h_write = beat_take && (beat_i.kind == BeatChannel);
    h_write_addr = ChanAddrW'(32'(fill_ptr_q) * ChanWords + 32'(beat_i.col) * Blocks
                              + 32'(beat_i.block));
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (32'(beat_i.block) * StreamLanes + lane < 32'(beat_i.job.n_rx)) begin
        h_write_data[lane] = beat_i.data[lane];
      end else begin
        h_write_data[lane] = '0;
      end
    end
  end

  pra_ram_1r1w #(
      .Depth (ChanDepth),
      .data_t(h_word_t)
  ) u_channel_store (
      .clk_i  (clk_i),
      .we_i   (h_write),
      .waddr_i(h_write_addr),
      .wdata_i(h_write_data),
      .re_i   (h_read),
      .raddr_i(ChanAddrW'(32'(form_slot_q) * ChanWords + 32'(h_col) * Blocks + 32'(h_block))),
      .rdata_o(h_data)
  );

  logic x_write;
  logic [StoreAddrW-1:0] x_write_addr;
  x_word_t x_write_data;
  logic apply_read;
  logic [Blocks-1:0][LayerIdxW-1:0] apply_col;
  logic [ReIdxW-1:0] apply_re;
  x_word_t x_data;

  // APPLY READ ENABLES
  // The issue strobe of the apply is combinational, and as the read enable
  // of the symbol store and the weight buffers it would drive 56 macro pins.
  // These RAMs therefore read in every cycle after one in which the apply
  // owns a full weight bank. The apply issues only in such cycles, and the
  // data of the other reads is not used. The bank bit of the weight address
  // comes from copies of apply_bank_q for the same reason.
  logic symbol_read;
  logic [Blocks-1:0] weight_read;
  logic [Blocks-1:0] weight_bank;

  pra_precode_copy #(
      .Width(1)
  ) u_symbol_read (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (bank_full_q[apply_bank_q]),
      .q_o   (symbol_read)
  );

  for (genvar block = 0; block < Blocks; block++) begin : g_weight_read
    pra_precode_copy #(
        .Width(2)
    ) u_read (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   ({bank_full_q[apply_bank_q], apply_bank_d}),
        .q_o   ({weight_read[block], weight_bank[block]})
    );
  end

  assign x_write = beat_take && (beat_i.kind == BeatSymbol);
  assign x_write_addr = StoreAddrW'(32'(fill_ptr_q) * SlotWords + 32'(beat_i.re));
  assign x_write_data = beat_i.data[MaxLayers-1:0];

  pra_ram_1r1w #(
      .Depth (StoreDepth),
      .data_t(x_word_t)
  ) u_symbol_store (
      .clk_i  (clk_i),
      .we_i   (x_write),
      .waddr_i(x_write_addr),
      .wdata_i(x_write_data),
      .re_i   (symbol_read),
      .raddr_i(StoreAddrW'(32'(apply_ptr_q) * SlotWords + 32'(apply_re))),
      .rdata_o(x_data)
  );

  // WEIGHT FORMING
  logic w_write;
  logic w_bank;
  logic [LayerIdxW-1:0] w_col;
  logic [AntBlockW-1:0] w_block;
  w_word_t w_write_data;

  typedef pra_cplx_m_t [MaxLayers-1:0][MaxLayers-1:0] factor_t;

  factor_t form_factor;
  logic signed [ExpW-1:0] slot_exp_q[Slots];  // beside the store, in flops

  always_ff @(posedge clk_i) begin
    if (fact_take) begin
      slot_exp_q[fact_ptr_q] <= fact_i.grp.exp;
    end
  end

  // FACTOR STORE
  // The factor takes 90 register-file macros of 46 bits. A register that
  // drives the address and enable pins of all of them misses the cycle before
  // buffering, so the store is split into banks of at most six macros, each
  // with its own copy of those registers. A bank is declared 32 words deep,
  // the depth of the macro, so that it still maps to one, although only the
  // first three words are used.
  localparam int unsigned FactorW = $bits(factor_t);
  localparam int unsigned FactorBankW = 276;
  localparam int unsigned FactorBanks = (FactorW + FactorBankW - 1) / FactorBankW;
  localparam int unsigned FactorDepth = 32;
  localparam int unsigned FactorAddrW = $clog2(FactorDepth);

  typedef struct packed {
    logic                read;
    logic [SlotIdxW-1:0] read_slot;
    logic                write_open;
    logic [SlotIdxW-1:0] write_slot;
  } factor_ctl_t;

  factor_ctl_t factor_ctl_d;
  factor_ctl_t [FactorBanks-1:0] factor_ctl;
  logic [FactorW-1:0] factor_write_data;
  logic [FactorW-1:0] factor_read_data;

  assign factor_ctl_d = '{
          read: factor_read,
          read_slot: form_ptr_d,
          write_open: fact_ready_d,
          write_slot: fact_ptr_d
      };
  assign factor_write_data = fact_i.m;
  assign form_factor = factor_read_data;

  for (genvar bank = 0; bank < FactorBanks; bank++) begin : g_factor
    localparam int unsigned Low = bank * FactorBankW;
    localparam int unsigned Width = (bank == FactorBanks - 1) ? FactorW - Low : FactorBankW;

    pra_precode_copy #(
        .Width($bits(factor_ctl_t))
    ) u_ctl (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (factor_ctl_d),
        .q_o   (factor_ctl[bank])
    );

    pra_ram_1r1w #(
        .Depth (FactorDepth),
        .data_t(logic [Width-1:0])
    ) u_factor_store (
        .clk_i  (clk_i),
        .we_i   (fact_valid_i && factor_ctl[bank].write_open),
        .waddr_i(FactorAddrW'(factor_ctl[bank].write_slot)),
        .wdata_i(factor_write_data[Low+:Width]),
        .re_i   (factor_ctl[bank].read),
        .raddr_i(FactorAddrW'(factor_ctl[bank].read_slot)),
        .rdata_o(factor_read_data[Low+:Width])
    );
  end

  always_ff @(posedge clk_i) begin
    if (form_launch) begin
      form_slot_q <= form_ptr_q;
    end
  end

  pra_precode_form #(
      .Cfg(Cfg)
  ) u_form (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_valid_i(form_start_q),
      .start_ready_o(form_ready),
      .m_i          (form_factor),
      .exp_i        (slot_exp_q[form_slot_q]),
      .n_layers_i   (slot_layers_q[form_slot_q]),
      .last_block_i (last_block(slot_rx_q[form_slot_q])),
      .bank_i       (form_busy_bank_q),
      .h_read_o     (h_read),
      .h_col_o      (h_col),
      .h_block_o    (h_block),
      .h_data_i     (h_data),
      .w_write_o    (w_write),
      .w_bank_o     (w_bank),
      .w_col_o      (w_col),
      .w_block_o    (w_block),
      .w_data_o     (w_write_data),
      .done_o       (form_done)
  );

  // WEIGHT BUFFERS
  // One RAM per antenna block holds both banks. The apply reads a layer
  // column for all antennas in one cycle.
  w_word_t [Blocks-1:0] w_data;

  for (genvar block = 0; block < Blocks; block++) begin : g_weights
    pra_ram_1r1w #(
        .Depth (WDepth),
        .data_t(w_word_t)
    ) u_weight_store (
        .clk_i  (clk_i),
        .we_i   (w_write && (w_block == AntBlockW'(block))),
        .waddr_i(WAddrW'({w_bank, w_col})),
        .wdata_i(w_write_data),
        .re_i   (weight_read[block]),
        .raddr_i(WAddrW'({weight_bank[block], apply_col[block]})),
        .rdata_o(w_data[block])
    );
  end

  // APPLY
  logic re_done;

  pra_precode_apply #(
      .Cfg(Cfg),
      .axis_req_t(axis_req_t),
      .axis_rsp_t(axis_rsp_t)
  ) u_apply (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .group_valid_i(bank_full_q[apply_bank_q]),
      .group_done_o (apply_done),
      .n_layers_i   (slot_layers_q[apply_ptr_q]),
      .last_block_i (last_block(slot_rx_q[apply_ptr_q])),
      .re_count_i   (slot_re_count_q[apply_ptr_q]),
      .read_o       (apply_read),
      .col_o        (apply_col),
      .re_o         (apply_re),
      .w_data_i     (w_data),
      .x_data_i     (x_data),
      .dl_req_o     (dl_req_o),
      .dl_rsp_i     (dl_rsp_i),
      .re_done_o    (re_done)
  );

  always_comb begin
    event_o = '0;
    event_o.re_precoded = re_done;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  closed_in_reset_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      !alive_q |-> !beat_ready_o && !fact_ready_o)
  else $error("pra_precode: ready in the first cycle after reset");

  downlink_beats_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      beat_valid_i |-> beat_i.job.downlink && (beat_i.kind != BeatSample))
  else $error("pra_precode: uplink beat received");

  beat_in_build_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      beat_valid_i |-> (32'(beat_i.job.n_rx) <= Cfg.max_rx) && (32'(beat_i.block) < Blocks))
  else
    $error(
        "pra_precode: beat of %0d antennas for a %0d-antenna build", beat_i.job.n_rx, Cfg.max_rx
    );

  downlink_factor_a :
  assert property (@(posedge clk_i) disable iff (sva_off) fact_valid_i |-> fact_i.grp.job.downlink)
  else $error("pra_precode: uplink factor received");

  factor_matches_slot_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      fact_take |-> (fact_i.grp.job.seq == slot_seq_q[fact_ptr_q]) &&
      (fact_i.grp.job.n_layers == slot_layers_q[fact_ptr_q]))
  else
    $error(
        "pra_precode: factor of job %0d met slot of job %0d",
        fact_i.grp.job.seq,
        slot_seq_q[fact_ptr_q]
    );

  // The registered ready flag and the bank copies follow the slot state
  fact_ready_registered_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      fact_ready_o == (slot_closed_q[fact_ptr_q] && !slot_factored_q[fact_ptr_q]))
  else $error("pra_precode: registered factor ready flag differs from the slot state");

  for (genvar bank = 0; bank < FactorBanks; bank++) begin : g_factor_ctl_a
    factor_ctl_copy_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        factor_ctl[bank] == {factor_read_q, form_ptr_q, fact_ready_q, fact_ptr_q})
    else $error("pra_precode: factor store bank %0d lost its control copy", bank);
  end

  factor_read_owned_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      factor_ready |-> slot_factored_q[form_ptr_q] && !slot_formed_q[form_ptr_q])
  else $error("pra_precode: factor read for slot %0d without a waiting factor", form_ptr_q);

  // The former takes the factor in the cycle after a store read of its slot
  factor_fresh_a :
  assert property (@(posedge clk_i) disable iff (sva_off) form_start_q |-> $past(
      factor_ctl[0].read
  ) && ($past(
      factor_ctl[0].read_slot
  ) == form_slot_q))
  else $error("pra_precode: factor of slot %0d taken without a fresh read", form_slot_q);

  launch_into_idle_former_a :
  assert property (@(posedge clk_i) disable iff (sva_off) form_start_q |-> form_ready)
  else $error("pra_precode: former started while busy");

  factor_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      fact_valid_i && !fact_ready_o |=> fact_valid_i && $stable(
      fact_i
  ))
  else $error("pra_precode: factor withdrawn");

  beat_held_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      beat_valid_i && !beat_ready_o |=> beat_valid_i)
  else $error("pra_precode: beat withdrawn");

  // Double-buffer ownership: the former writes only a bank the apply does
  // not own, and the apply reads only a full bank.
  weight_write_owned_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      w_write |-> !bank_full_q[w_bank] && (w_bank == form_busy_bank_q))
  else $error("pra_precode: weights written into bank %0d while it is applied", w_bank);

  apply_read_enabled_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      apply_read |-> symbol_read && (&weight_read))
  else $error("pra_precode: apply issued without its RAM reads enabled");

  weight_bank_copy_a :
  assert property (@(posedge clk_i) disable iff (sva_off) weight_bank == {Blocks{apply_bank_q}})
  else $error("pra_precode: weight buffer lost its copy of the apply bank");

  weight_read_owned_a :
  assert property (@(posedge clk_i) disable iff (sva_off) apply_read |-> bank_full_q[apply_bank_q])
  else $error("pra_precode: weights read from an empty bank");

  slot_release_owned_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      apply_done |-> slot_busy_q[apply_ptr_q] && slot_closed_q[apply_ptr_q] &&
      slot_factored_q[apply_ptr_q] && slot_formed_q[apply_ptr_q])
  else $error("pra_precode: slot %0d released before it was formed", apply_ptr_q);

  fill_slot_free_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      fill_claim |-> !slot_closed_q[fill_ptr_q] && !slot_factored_q[fill_ptr_q] &&
      !slot_formed_q[fill_ptr_q])
  else $error("pra_precode: slot %0d refilled before its release", fill_ptr_q);
`endif

endmodule
