// Group buffers, whitening of each RE, context store and engine dispatch.
module pra_whiten #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type beat_t = pra_pkg::pra_beat_t,
    parameter type fact_t = pra_pkg::pra_fact_t,
    parameter type grp_t = pra_pkg::pra_ctx_grp_t,
    parameter type vec_t = pra_pkg::pra_vec_t,
    parameter type req_t = pra_pkg::pra_ctx_req_t,
    parameter type rsp_t = pra_pkg::pra_ctx_rsp_t,
    localparam int unsigned NumEngines = Cfg.num_engines,
    localparam int unsigned NumReq = Cfg.num_engines * 5,
    localparam int unsigned SlotW = pra_pkg::SlotW,
    localparam int unsigned TagW = pra_pkg::RobIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // Framed beats
    input  logic  beat_valid_i,
    input  beat_t beat_i,
    output logic  beat_ready_o,

    // Factorization
    input  logic  fact_valid_i,
    input  fact_t fact_i,
    output logic  fact_ready_o,

    // Engines and ROB banks
    output logic [NumEngines-1:0]           vec_valid_o,
    output vec_t                            vec_o      [NumEngines],
    input  logic [NumEngines-1:0]           vec_ready_i,
    input  logic [NumEngines-1:0]           rob_free_i,
    input  logic [NumEngines-1:0][TagW-1:0] rob_tag_i,
    output logic [NumEngines-1:0]           rob_alloc_o,

    // Context read port and releases
    input  logic [    NumReq-1:0]            ctx_req_valid_i,
    input  req_t                             ctx_req_i          [NumReq],
    output logic [    NumReq-1:0]            ctx_req_ready_o,
    output logic [    NumReq-1:0]            ctx_rsp_valid_o,
    output rsp_t                             ctx_rsp_o,
    input  logic [NumEngines-1:0]            ctx_release_valid_i,
    input  logic [NumEngines-1:0][SlotW-1:0] ctx_release_slot_i,

    output logic [31:0] stall_cycles_o
);

  import pra_pkg::*;

  localparam int unsigned Lanes = StreamLanes;
  localparam int unsigned LaneW = $clog2(StreamLanes);
  localparam int unsigned Banks = 3;
  localparam int unsigned BankW = $clog2(Banks);
  localparam int unsigned AW = 18;
  localparam int unsigned BlockW = 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutIdxW = $clog2(OutDepth);
  localparam int unsigned RxBits = Lanes * 2 * SampleW;
  localparam int unsigned ABits = Lanes * 2 * AW;
  localparam int unsigned RxSlices = 2;  // channel and sample RAMs, 8 macros each
  localparam int unsigned ASlices = 3;  // A RAM, 6 macros each

  typedef enum logic [2:0] {
    BankFree,
    BankFill,
    BankClosed,
    BankForming,
    BankFormed,
    BankLoaded,
    BankSkip
  } bank_state_e;

  typedef enum logic [1:0] {
    ChanFree,
    ChanFill,
    ChanHeld
  } chan_state_e;

  // ENABLE AFTER RESET
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // BANK STATE
  bank_state_e              state_q       [Banks];
  bank_state_e              state_d       [Banks];
  chan_state_e              chan_q        [Banks];
  chan_state_e              chan_d        [Banks];
  logic        [ReCntW-1:0] re_count_q    [Banks];
  logic        [   RxW-1:0] n_rx_q        [Banks];
  logic        [LayerW-1:0] n_layers_q    [Banks];
  logic        [    KW-1:0] k_q           [Banks];
  logic        [  SeqW-1:0] seq_q         [Banks];
  logic        [ SlotW-1:0] slot_q        [Banks];
  logic signed [  ExpW-1:0] exp_q         [Banks];
  logic        [ BankW-1:0] wr_bank_q;
  logic        [ BankW-1:0] wr_bank_d;
  logic        [ BankW-1:0] form_bank_q;
  logic        [ BankW-1:0] form_bank_d;
  logic        [ BankW-1:0] whiten_bank_q;
  logic        [ BankW-1:0] whiten_bank_d;

  function automatic logic [BankW-1:0] next_bank(logic [BankW-1:0] bank);
    return (32'(bank) == Banks - 1) ? '0 : bank + 1'b1;
  endfunction

  function automatic logic [1:0] blocks_of(logic [RxW-1:0] n_rx);
    return 2'((32'(n_rx) + Lanes - 1) >> LaneW);
  endfunction

  // BEAT INTAKE
  // Channel columns have their own banks, freed once A is formed, so that the
  // next group's channel part can pass to the factorization while the
  // previous group is still being whitened.
  logic beat_take;
  logic beat_close;
  logic chan_open;
  logic group_open;

  assign chan_open = (chan_q[wr_bank_q] inside {ChanFree, ChanFill});
  assign group_open = (state_q[wr_bank_q] inside {BankFree, BankFill});
  assign beat_ready_o = enable_q && ((beat_i.kind == BeatChannel) ? chan_open : group_open);
  assign beat_take = beat_valid_i && beat_ready_o;
  assign beat_close = beat_take && (beat_i.kind == BeatClose);

  // FORMING A
  // The factorization stays at the input until the context is loaded, so M
  // and perm are read from it while A is formed.
  logic                 form_active;
  logic                 form_issue;
  logic                 form_done_q;
  logic                 form_done_d;
  logic [   BlockW-1:0] form_block_q;
  logic [   BlockW-1:0] form_block_d;
  logic [LayerIdxW-1:0] form_depth_q;
  logic [LayerIdxW-1:0] form_depth_d;
  logic [LayerIdxW-1:0] form_term_q;
  logic [LayerIdxW-1:0] form_term_d;
  logic [   LayerW-1:0] form_layers;
  logic [          1:0] form_blocks;
  logic                 form_term_last;
  logic                 form_depth_last;
  logic                 form_block_last;
  logic                 fact_discard;
  logic                 form_start;
  logic                 a_complete;

  assign form_layers = n_layers_q[form_bank_q];
  assign form_blocks = blocks_of(n_rx_q[form_bank_q]);
  assign form_active = (state_q[form_bank_q] == BankForming);
  assign form_issue = form_active && !form_done_q;
  assign form_term_last = (32'(form_term_q) + 1 >= 32'(form_layers));
  assign form_depth_last = (32'(form_depth_q) + 1 >= 32'(form_layers));
  assign form_block_last = (32'(form_block_q) + 1 >= 32'(form_blocks));

  assign fact_discard = enable_q && fact_valid_i && (state_q[form_bank_q] == BankClosed)
      && (re_count_q[form_bank_q] == '0);
  assign form_start = enable_q && fact_valid_i && (state_q[form_bank_q] == BankClosed)
      && (re_count_q[form_bank_q] != '0);

  always_comb begin
    form_done_d  = form_done_q;
    form_block_d = form_block_q;
    form_depth_d = form_depth_q;
    form_term_d  = form_term_q;
    if (form_start) begin
      form_done_d  = 1'b0;
      form_block_d = '0;
      form_depth_d = '0;
      form_term_d  = '0;
    end else if (form_issue) begin
      if (!form_term_last) begin
        form_term_d = form_term_q + 1'b1;
      end else if (!form_depth_last) begin
        form_depth_d = form_depth_q + 1'b1;
        form_term_d  = form_depth_q + 1'b1;
      end else if (!form_block_last) begin
        form_block_d = form_block_q + 1'b1;
        form_depth_d = '0;
        form_term_d  = '0;
      end else begin
        form_done_d = 1'b1;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_done_q  <= 1'b0;
      form_block_q <= '0;
      form_depth_q <= '0;
      form_term_q  <= '0;
    end else begin
      form_done_q  <= form_done_d;
      form_block_q <= form_block_d;
      form_depth_q <= form_depth_d;
      form_term_q  <= form_term_d;
    end
  end

  // CONTEXT LOAD
  logic             load_valid;
  logic             load_ready;
  logic [SlotW-1:0] load_slot;
  logic             load_stall;

  assign load_valid   = enable_q && (state_q[form_bank_q] == BankFormed);
  assign fact_ready_o = fact_discard || (load_valid && load_ready);

  // WHITENING
  logic                 whiten_active;
  logic                 whiten_issue;
  logic [   ReIdxW-1:0] whiten_re_q;
  logic [   ReIdxW-1:0] whiten_re_d;
  logic [LayerIdxW-1:0] whiten_depth_q;
  logic [LayerIdxW-1:0] whiten_depth_d;
  logic [   BlockW-1:0] whiten_block_q;
  logic [   BlockW-1:0] whiten_block_d;
  logic [   LayerW-1:0] whiten_layers;
  logic [          1:0] whiten_blocks;
  logic                 whiten_block_last;
  logic                 whiten_depth_last;
  logic                 whiten_re_last;
  logic                 whiten_re_start;
  logic                 whiten_end;
  logic                 out_room;

  assign whiten_layers = n_layers_q[whiten_bank_q];
  assign whiten_blocks = blocks_of(n_rx_q[whiten_bank_q]);
  assign whiten_active = (state_q[whiten_bank_q] == BankLoaded);
  assign whiten_block_last = (32'(whiten_block_q) + 1 >= 32'(whiten_blocks));
  assign whiten_depth_last = (32'(whiten_depth_q) + 1 >= 32'(whiten_layers));
  assign whiten_re_last = (32'(whiten_re_q) + 1 >= 32'(re_count_q[whiten_bank_q]));
  assign whiten_re_start = (whiten_depth_q == '0) && (whiten_block_q == '0);

  // Forming A takes the multipliers first, because it is short and the next
  // group cannot load before it ends.
  assign whiten_issue = whiten_active && !form_issue && (!whiten_re_start || out_room);
  assign whiten_end = whiten_issue && whiten_block_last && whiten_depth_last && whiten_re_last;

  always_comb begin
    whiten_re_d    = whiten_re_q;
    whiten_depth_d = whiten_depth_q;
    whiten_block_d = whiten_block_q;
    if (whiten_issue) begin
      if (!whiten_block_last) begin
        whiten_block_d = whiten_block_q + 1'b1;
      end else if (!whiten_depth_last) begin
        whiten_block_d = '0;
        whiten_depth_d = whiten_depth_q + 1'b1;
      end else begin
        whiten_block_d = '0;
        whiten_depth_d = '0;
        whiten_re_d    = whiten_re_last ? '0 : whiten_re_q + 1'b1;
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      whiten_re_q    <= '0;
      whiten_depth_q <= '0;
      whiten_block_q <= '0;
    end else begin
      whiten_re_q    <= whiten_re_d;
      whiten_depth_q <= whiten_depth_d;
      whiten_block_q <= whiten_block_d;
    end
  end

  // STATE UPDATE
  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      state_d[bank] = state_q[bank];
      chan_d[bank]  = chan_q[bank];
    end

    if (beat_take && (beat_i.kind == BeatChannel)) begin
      chan_d[wr_bank_q] = ChanFill;
    end
    if (beat_take && (beat_i.kind != BeatChannel) && (state_q[wr_bank_q] == BankFree)) begin
      state_d[wr_bank_q] = BankFill;
    end
    if (beat_close) begin
      state_d[wr_bank_q] = beat_i.drop ? BankSkip : BankClosed;
      chan_d[wr_bank_q]  = beat_i.drop ? ChanFree : ChanHeld;
    end

    if (fact_discard) begin
      state_d[form_bank_q] = BankSkip;
      chan_d[form_bank_q]  = ChanFree;
    end
    if (form_start) begin
      state_d[form_bank_q] = BankForming;
    end
    if (a_complete) begin
      state_d[form_bank_q] = BankFormed;
      chan_d[form_bank_q]  = ChanFree;
    end
    if (load_valid && load_ready) begin
      state_d[form_bank_q] = BankLoaded;
    end

    if (whiten_end || (state_q[whiten_bank_q] == BankSkip)) begin
      state_d[whiten_bank_q] = BankFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < Banks; bank++) begin
        state_q[bank] <= BankFree;
        chan_q[bank]  <= ChanFree;
      end
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        state_q[bank] <= state_d[bank];
        chan_q[bank]  <= chan_d[bank];
      end
    end
  end

  // BANK POINTERS
  always_comb begin
    wr_bank_d     = wr_bank_q;
    form_bank_d   = form_bank_q;
    whiten_bank_d = whiten_bank_q;
    if (beat_close) begin
      wr_bank_d = next_bank(wr_bank_q);
    end
    if (fact_discard || (load_valid && load_ready) || (state_q[form_bank_q] == BankSkip)) begin
      form_bank_d = next_bank(form_bank_q);
    end
    if (whiten_end || (state_q[whiten_bank_q] == BankSkip)) begin
      whiten_bank_d = next_bank(whiten_bank_q);
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_bank_q     <= '0;
      form_bank_q   <= '0;
      whiten_bank_q <= '0;
    end else begin
      wr_bank_q     <= wr_bank_d;
      form_bank_q   <= form_bank_d;
      whiten_bank_q <= whiten_bank_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_close) begin
      re_count_q[wr_bank_q] <= beat_i.re_count;
      n_rx_q[wr_bank_q]     <= beat_i.job.n_rx;
      n_layers_q[wr_bank_q] <= beat_i.job.n_layers;
      k_q[wr_bank_q]        <= beat_i.job.k;
      seq_q[wr_bank_q]      <= beat_i.job.seq;
    end
    if (load_valid && load_ready) begin
      slot_q[form_bank_q] <= load_slot;
      exp_q[form_bank_q]  <= fact_i.grp.exp;
    end
  end

  // BUFFERS
  logic [Banks-1:0] chan_writable;
  logic [Banks-1:0] bank_open;
  logic [Banks-1:0] bank_forming;
  logic [Banks-1:0] bank_loaded;
  logic [RxBits-1:0] chan_rdata;
  logic [RxBits-1:0] sample_rdata;
  logic [ABits-1:0] a_rdata;
  logic [ABits-1:0] a_wr_data;
  logic [ASlices-1:0] a_wr_valid;
  logic [ASlices-1:0][BankW-1:0] a_wr_bank;
  logic [ASlices-1:0][LayerIdxW-1:0] a_wr_depth;
  logic [ASlices-1:0][BlockW-1:0] a_wr_block;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      chan_writable[bank] = (chan_q[bank] inside {ChanFree, ChanFill});
      bank_open[bank] = (state_q[bank] inside {BankFree, BankFill});
      bank_forming[bank] = (state_q[bank] == BankForming);
      bank_loaded[bank] = (state_q[bank] == BankLoaded);
    end
  end

  assign a_complete = a_wr_valid[0] && (a_wr_bank[0] == form_bank_q)
      && (32'(a_wr_depth[0]) + 1 == 32'(form_layers))
      && (32'(a_wr_block[0]) + 1 == 32'(form_blocks));

  pra_whiten_buffers #(
      .Cfg     (Cfg),
      .Banks   (Banks),
      .BlockW  (BlockW),
      .AW      (AW),
      .RxSlices(RxSlices),
      .ASlices (ASlices)
  ) u_buffers (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chan_writable_i(chan_writable),
      .group_open_i   (bank_open),
      .forming_i      (bank_forming),
      .loaded_i       (bank_loaded),
      .form_done_i    (form_done_q),
      .form_issue_i   (form_issue),
      .out_room_i     (out_room),
      .write_bank_i   (wr_bank_d),
      .form_bank_i    (form_bank_d),
      .form_term_i    (form_term_d),
      .form_block_i   (form_block_d),
      .whiten_bank_i  (whiten_bank_d),
      .whiten_re_i    (whiten_re_d),
      .whiten_depth_i (whiten_depth_d),
      .whiten_block_i (whiten_block_d),
      .beat_valid_i   (beat_valid_i && enable_q),
      .beat_kind_i    (beat_i.kind),
      .beat_col_i     (beat_i.col),
      .beat_re_i      (beat_i.re),
      .beat_block_i   (beat_i.block),
      .beat_data_i    (beat_i.data),
      .perm_i         (fact_i.grp.perm),
      .a_wr_valid_i   (a_wr_valid),
      .a_wr_bank_i    (a_wr_bank),
      .a_wr_depth_i   (a_wr_depth),
      .a_wr_block_i   (a_wr_block),
      .a_wr_data_i    (a_wr_data),
      .chan_rdata_o   (chan_rdata),
      .sample_rdata_o (sample_rdata),
      .a_rdata_o      (a_rdata)
  );

  // OPERATION REGISTER
  // Control follows the RAM read by one cycle to meet its data.
  logic                        op_valid_q;
  logic                        op_form_q;
  logic                        op_first_q;
  logic                        op_last_q;
  logic                        op_row_last_q;
  logic        [    BankW-1:0] op_bank_q;
  logic        [LayerIdxW-1:0] op_depth_q;
  logic        [   BlockW-1:0] op_block_q;
  logic signed [     ExpW-1:0] op_exp_q;
  logic        [    Lanes-1:0] op_lanes_q;
  pra_cplx_m_t                 op_m_q;
  logic        [    Lanes-1:0] issue_lanes;
  logic        [      RxW-1:0] issue_rx;
  logic        [   BlockW-1:0] issue_block;

  assign issue_rx = form_issue ? n_rx_q[form_bank_q] : n_rx_q[whiten_bank_q];
  assign issue_block = form_issue ? form_block_q : whiten_block_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      issue_lanes[lane] = (32'(issue_block) * Lanes + lane) < 32'(issue_rx);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= form_issue || whiten_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (form_issue) begin
      op_form_q     <= 1'b1;
      op_first_q    <= (form_term_q == form_depth_q);
      op_last_q     <= form_term_last;
      op_row_last_q <= form_depth_last;
      op_bank_q     <= form_bank_q;
      op_depth_q    <= form_depth_q;
      op_block_q    <= form_block_q;
      op_exp_q      <= fact_i.grp.exp;
      op_lanes_q    <= issue_lanes;
      op_m_q        <= fact_i.m[form_term_q][form_depth_q];
    end else if (whiten_issue) begin
      op_form_q     <= 1'b0;
      op_first_q    <= (whiten_block_q == '0);
      op_last_q     <= whiten_block_last;
      op_row_last_q <= whiten_depth_last;
      op_bank_q     <= whiten_bank_q;
      op_depth_q    <= whiten_depth_q;
      op_block_q    <= whiten_block_q;
      op_exp_q      <= exp_q[whiten_bank_q];
      op_lanes_q    <= issue_lanes;
    end
  end

  // MULTIPLIER ARRAY
  logic                        z_valid;
  logic        [LayerIdxW-1:0] z_depth;
  logic                        z_end;
  pra_cplx_z_t                 z_value;

  pra_whiten_mac #(
      .Cfg        (Cfg),
      .BankW      (BankW),
      .WriteCopies(ASlices)
  ) u_mac (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_valid_i   (op_valid_q),
      .op_form_i    (op_form_q),
      .op_first_i   (op_first_q),
      .op_last_i    (op_last_q),
      .op_row_last_i(op_row_last_q),
      .op_bank_i    (op_bank_q),
      .op_depth_i   (op_depth_q),
      .op_block_i   (op_block_q),
      .op_exp_i     (op_exp_q),
      .lane_valid_i (op_lanes_q),
      .m_i          (op_m_q),
      .a_i          (a_rdata),
      .h_i          (chan_rdata),
      .y_i          (sample_rdata),
      .a_wr_valid_o (a_wr_valid),
      .a_wr_bank_o  (a_wr_bank),
      .a_wr_depth_o (a_wr_depth),
      .a_wr_block_o (a_wr_block),
      .a_wr_data_o  (a_wr_data),
      .z_valid_o    (z_valid),
      .z_depth_o    (z_depth),
      .z_end_o      (z_end),
      .z_o          (z_value)
  );

  // OUTPUT BUFFER
  // An entry is reserved when an RE starts, so the pipeline never stalls.
  vec_t                out_q          [OutDepth];
  logic [OutDepth-1:0] out_complete_q;
  logic [ OutIdxW-1:0] out_alloc_q;
  logic [ OutIdxW-1:0] out_fill_q;
  logic [ OutIdxW-1:0] out_pop_q;
  logic [   OutIdxW:0] out_count_q;
  logic                out_alloc;
  logic                out_pop;
  logic                dispatch_ready;

  assign out_room  = (32'(out_count_q) < OutDepth);
  assign out_alloc = whiten_issue && whiten_re_start;
  assign out_pop   = out_complete_q[out_pop_q] && dispatch_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_complete_q <= '0;
      out_alloc_q    <= '0;
      out_fill_q     <= '0;
      out_pop_q      <= '0;
      out_count_q    <= '0;
    end else begin
      if (out_alloc) begin
        out_alloc_q <= out_alloc_q + 1'b1;
      end
      if (z_valid && z_end) begin
        out_fill_q <= out_fill_q + 1'b1;
        out_complete_q[out_fill_q] <= 1'b1;
      end
      if (out_pop) begin
        out_pop_q <= out_pop_q + 1'b1;
        out_complete_q[out_pop_q] <= 1'b0;
      end
      out_count_q <= out_count_q + (OutIdxW + 1)'(out_alloc) - (OutIdxW + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_alloc) begin
      out_q[out_alloc_q].k        <= k_q[whiten_bank_q];
      out_q[out_alloc_q].z        <= '0;
      out_q[out_alloc_q].n_layers <= whiten_layers;
      out_q[out_alloc_q].slot     <= slot_q[whiten_bank_q];
      out_q[out_alloc_q].tag      <= '0;
      out_q[out_alloc_q].re       <= whiten_re_q;
      out_q[out_alloc_q].seq      <= seq_q[whiten_bank_q];
      out_q[out_alloc_q].last     <= whiten_re_last;
    end
    if (z_valid) begin
      out_q[out_fill_q].z[z_depth] <= z_value;
    end
  end

  // DISPATCH
  pra_dispatch #(
      .Cfg  (Cfg),
      .vec_t(vec_t)
  ) u_dispatch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_complete_q[out_pop_q]),
      .in_i       (out_q[out_pop_q]),
      .in_ready_o (dispatch_ready),
      .vec_valid_o(vec_valid_o),
      .vec_o      (vec_o),
      .vec_ready_i(vec_ready_i),
      .rob_free_i (rob_free_i),
      .rob_tag_i  (rob_tag_i),
      .rob_alloc_o(rob_alloc_o)
  );

  // CONTEXT STORE
  pra_ctx_store #(
      .Cfg  (Cfg),
      .grp_t(grp_t),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_ctx_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_q),
      .load_valid_i   (load_valid),
      .load_grp_i     (fact_i.grp),
      .load_l_i       (fact_i.l),
      .load_count_i   (re_count_q[form_bank_q]),
      .load_ready_o   (load_ready),
      .load_slot_o    (load_slot),
      .stall_o        (load_stall),
      .release_valid_i(ctx_release_valid_i),
      .release_slot_i (ctx_release_slot_i),
      .req_valid_i    (ctx_req_valid_i),
      .req_i          (ctx_req_i),
      .req_ready_o    (ctx_req_ready_o),
      .rsp_valid_o    (ctx_rsp_valid_o),
      .rsp_o          (ctx_rsp_o)
  );

  // STALL COUNTER
  logic [31:0] stall_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_cycles_q <= '0;
    end else if (load_stall) begin
      stall_cycles_q <= stall_cycles_q + 1'b1;
    end
  end

  assign stall_cycles_o = stall_cycles_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  beat_stable_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ));

  fact_stable_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      fact_valid_i && !fact_ready_o |=> fact_valid_i && $stable(
      fact_i
  ));

  fact_matches_group_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      fact_valid_i && fact_ready_o |-> fact_i.grp.job.seq == seq_q[form_bank_q])
  else
    $error(
        "pra_whiten: factorization of group %0d met group %0d",
        fact_i.grp.job.seq,
        seq_q[form_bank_q]
    );

  one_issue_a :
  assert property (@(posedge clk_i) disable iff (in_reset) !(form_issue && whiten_issue));

  out_no_underflow_a :
  assert property (@(posedge clk_i) disable iff (in_reset) out_pop |-> out_count_q != '0);

  out_no_overflow_a :
  assert property (@(posedge clk_i) disable iff (in_reset) 32'(out_count_q) <= OutDepth);

  out_fill_reserved_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      z_valid |-> out_count_q != '0 && !out_complete_q[out_fill_q]);

  no_beat_into_busy_bank_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      beat_take |-> (beat_i.kind == BeatChannel) ? chan_open : group_open);

  channel_held_while_forming_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      form_issue |-> chan_q[form_bank_q] == ChanHeld);

  for (genvar slice = 0; slice < RxSlices; slice++) begin : g_rx_slice_checks
    rx_slice_ports_a :
    assert property (@(posedge clk_i) disable iff (in_reset)
        u_buffers.g_rx_slice[slice].chan_we == (u_buffers.chan_beat && beat_ready_o)
        && u_buffers.g_rx_slice[slice].sample_we == (u_buffers.sample_beat && beat_ready_o)
        && u_buffers.g_rx_slice[slice].chan_re == form_issue
        && u_buffers.g_rx_slice[slice].sample_re == whiten_issue);

    rx_slice_copies_a :
    assert property (@(posedge clk_i) disable iff (in_reset)
        u_buffers.chan_wr_bank_q[slice] == wr_bank_q
        && u_buffers.sample_wr_bank_q[slice] == wr_bank_q
        && u_buffers.chan_rd_q[slice].bank == form_bank_q
        && u_buffers.chan_rd_q[slice].term == form_term_q
        && u_buffers.chan_rd_q[slice].block == form_block_q
        && u_buffers.sample_rd_q[slice].bank == whiten_bank_q
        && u_buffers.sample_rd_q[slice].re == whiten_re_q
        && u_buffers.sample_rd_q[slice].depth == whiten_depth_q
        && u_buffers.sample_rd_q[slice].block == whiten_block_q);
  end

  for (genvar slice = 0; slice < ASlices; slice++) begin : g_a_slice_checks
    a_slice_read_a :
    assert property (@(posedge clk_i) disable iff (in_reset)
        u_buffers.g_a_slice[slice].re == whiten_issue
        && u_buffers.g_a_slice[slice].pos.bank == whiten_bank_q
        && u_buffers.g_a_slice[slice].pos.depth == whiten_depth_q
        && u_buffers.g_a_slice[slice].pos.block == whiten_block_q);
  end

  // load_slot names a slot only while load_ready is high, so the banks take
  // it on an accepted load and hold their slots otherwise.
  logic [Banks-1:0][SlotW-1:0] bank_slots;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_slots
    assign bank_slots[bank] = slot_q[bank];
  end

  slot_only_on_load_a :
  assert property (@(posedge clk_i) disable iff (in_reset) !(load_valid && load_ready) |=> $stable(
      bank_slots
  ));
`endif

endmodule
