// Channel, sample and A buffers of the whitening unit, cut into macro slices.
module pra_whiten_buffers #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter int unsigned Banks = 3,
    parameter int unsigned BlockW = 1,
    parameter int unsigned AW = 18,
    parameter int unsigned RxSlices = 2,
    parameter int unsigned ASlices = 3,
    localparam int unsigned BankW = $clog2(Banks),
    localparam int unsigned LayerIdxW = pra_pkg::LayerIdxW,
    localparam int unsigned ReIdxW = pra_pkg::ReIdxW,
    localparam int unsigned RxBits = pra_pkg::StreamLanes * 2 * pra_pkg::SampleW,
    localparam int unsigned ABits = pra_pkg::StreamLanes * 2 * AW
) (
    input logic clk_i,
    input logic rst_ni,

    // Bank state, decoded per bank
    input logic [Banks-1:0] chan_writable_i,
    input logic [Banks-1:0] group_open_i,
    input logic [Banks-1:0] forming_i,
    input logic [Banks-1:0] loaded_i,
    input logic             form_done_i,
    input logic             form_issue_i,
    input logic             out_room_i,

    // Next bank pointers and positions
    input logic [    BankW-1:0] write_bank_i,
    input logic [    BankW-1:0] form_bank_i,
    input logic [LayerIdxW-1:0] form_term_i,
    input logic [   BlockW-1:0] form_block_i,
    input logic [    BankW-1:0] whiten_bank_i,
    input logic [   ReIdxW-1:0] whiten_re_i,
    input logic [LayerIdxW-1:0] whiten_depth_i,
    input logic [   BlockW-1:0] whiten_block_i,

    // Beat writes
    input logic beat_valid_i,
    input pra_pkg::pra_beat_kind_e beat_kind_i,
    input logic [LayerIdxW-1:0] beat_col_i,
    input logic [ReIdxW-1:0] beat_re_i,
    input logic [pra_pkg::AntBlockW-1:0] beat_block_i,
    input logic [RxBits-1:0] beat_data_i,
    input logic [pra_pkg::MaxLayers-1:0][LayerIdxW-1:0] perm_i,  // of the forming group

    // A writes
    input logic [ASlices-1:0]                a_wr_valid_i,
    input logic [ASlices-1:0][    BankW-1:0] a_wr_bank_i,
    input logic [ASlices-1:0][LayerIdxW-1:0] a_wr_depth_i,
    input logic [ASlices-1:0][   BlockW-1:0] a_wr_block_i,
    input logic [  ABits-1:0]                a_wr_data_i,

    // Read data
    output logic [RxBits-1:0] chan_rdata_o,
    output logic [RxBits-1:0] sample_rdata_o,
    output logic [ ABits-1:0] a_rdata_o
);

  import pra_pkg::*;

  localparam int unsigned Lanes = StreamLanes;
  localparam int unsigned Layers = Cfg.max_layers;
  localparam int unsigned Blocks = (Cfg.max_rx + Lanes - 1) / Lanes;
  localparam int unsigned ChanDepth = Banks * Layers * Blocks;
  localparam int unsigned SampleDepth = Banks * MaxGroupSize * Blocks;
  localparam int unsigned ChanAddrW = $clog2(ChanDepth);
  localparam int unsigned SampleAddrW = $clog2(SampleDepth);
  localparam int unsigned RxSliceW = RxBits / RxSlices;
  localparam int unsigned ASliceW = ABits / ASlices;

  typedef logic [RxSliceW-1:0] rx_slice_t;
  typedef logic [ASliceW-1:0] a_slice_t;

  typedef struct packed {
    logic [BankW-1:0]     bank;
    logic [LayerIdxW-1:0] term;
    logic [BlockW-1:0]    block;
  } form_pos_t;

  typedef struct packed {
    logic [BankW-1:0]     bank;
    logic [ReIdxW-1:0]    re;
    logic [LayerIdxW-1:0] depth;
    logic [BlockW-1:0]    block;
  } whiten_pos_t;

  typedef struct packed {
    logic [BankW-1:0]     bank;
    logic [LayerIdxW-1:0] depth;
    logic [BlockW-1:0]    block;
  } row_pos_t;

  // BEATS WRITTEN
  logic chan_beat;
  logic sample_beat;

  assign chan_beat = beat_valid_i && (beat_kind_i == BeatChannel) && (32'(beat_col_i) < Layers)
      && (32'(beat_block_i) < Blocks);
  assign sample_beat = beat_valid_i && (beat_kind_i == BeatSample) && (32'(beat_block_i) < Blocks);

  // SLICE COPIES
  // Every slice takes its addresses and enables from its own copies of the
  // bank pointers and counters, because one flop would otherwise drive the
  // pins of up to 34 macros. The copies carry keep, because Yosys merges
  // flops that share their next state.
  logic        [BankW-1:0] chan_wr_bank_q  [RxSlices];
  logic        [BankW-1:0] sample_wr_bank_q[RxSlices];
  form_pos_t               chan_rd_q       [RxSlices];
  whiten_pos_t             sample_rd_q     [RxSlices];
  row_pos_t                a_rd_q          [ ASlices];

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slice = 0; slice < RxSlices; slice++) begin
        chan_wr_bank_q[slice]   <= '0;
        sample_wr_bank_q[slice] <= '0;
        chan_rd_q[slice]        <= '0;
        sample_rd_q[slice]      <= '0;
      end
      for (int slice = 0; slice < ASlices; slice++) begin
        a_rd_q[slice] <= '0;
      end
    end else begin
      for (int slice = 0; slice < RxSlices; slice++) begin
        chan_wr_bank_q[slice] <= write_bank_i;
        sample_wr_bank_q[slice] <= write_bank_i;
        chan_rd_q[slice] <= '{bank: form_bank_i, term: form_term_i, block: form_block_i};
        sample_rd_q[slice] <= '{
            bank: whiten_bank_i,
            re: whiten_re_i,
            depth: whiten_depth_i,
            block: whiten_block_i
        };
      end
      for (int slice = 0; slice < ASlices; slice++) begin
        a_rd_q[slice] <= '{bank: whiten_bank_i, depth: whiten_depth_i, block: whiten_block_i};
      end
    end
  end

  // CHANNEL AND SAMPLE SLICES
  for (genvar slice = 0; slice < RxSlices; slice++) begin : g_rx_slice
    form_pos_t                     chan_pos;
    whiten_pos_t                   sample_pos;
    logic                          chan_we;
    logic        [  ChanAddrW-1:0] chan_waddr;
    logic                          chan_re;
    logic        [  ChanAddrW-1:0] chan_raddr;
    logic                          sample_we;
    logic        [SampleAddrW-1:0] sample_waddr;
    logic                          sample_re;
    logic        [SampleAddrW-1:0] sample_raddr;

    assign chan_pos = chan_rd_q[slice];
    assign sample_pos = sample_rd_q[slice];

    assign chan_we = chan_beat && chan_writable_i[chan_wr_bank_q[slice]];
    assign chan_waddr = ChanAddrW'(((32'(chan_wr_bank_q[slice]) * Layers) + 32'(beat_col_i))
                                   * Blocks + 32'(beat_block_i));
    assign chan_re = forming_i[chan_pos.bank] && !form_done_i;
    assign chan_raddr = ChanAddrW'(((32'(chan_pos.bank) * Layers)
                                    + 32'(perm_i[chan_pos.term])) * Blocks
                                   + 32'(chan_pos.block));

    assign sample_we = sample_beat && group_open_i[sample_wr_bank_q[slice]];
    assign sample_waddr = SampleAddrW'(((32'(sample_wr_bank_q[slice]) * MaxGroupSize)
                                        + 32'(beat_re_i)) * Blocks + 32'(beat_block_i));
    assign sample_re = loaded_i[sample_pos.bank] && !form_issue_i
        && ((sample_pos.depth != '0) || (sample_pos.block != '0) || out_room_i);
    assign sample_raddr = SampleAddrW'(((32'(sample_pos.bank) * MaxGroupSize)
                                        + 32'(sample_pos.re)) * Blocks + 32'(sample_pos.block));

    pra_ram_1r1w #(
        .Depth (ChanDepth),
        .data_t(rx_slice_t)
    ) u_chan_ram (
        .clk_i  (clk_i),
        .we_i   (chan_we),
        .waddr_i(chan_waddr),
        .wdata_i(beat_data_i[slice*RxSliceW+:RxSliceW]),
        .re_i   (chan_re),
        .raddr_i(chan_raddr),
        .rdata_o(chan_rdata_o[slice*RxSliceW+:RxSliceW])
    );

    pra_ram_1r1w #(
        .Depth (SampleDepth),
        .data_t(rx_slice_t)
    ) u_sample_ram (
        .clk_i  (clk_i),
        .we_i   (sample_we),
        .waddr_i(sample_waddr),
        .wdata_i(beat_data_i[slice*RxSliceW+:RxSliceW]),
        .re_i   (sample_re),
        .raddr_i(sample_raddr),
        .rdata_o(sample_rdata_o[slice*RxSliceW+:RxSliceW])
    );
  end

  // A SLICES
  for (genvar slice = 0; slice < ASlices; slice++) begin : g_a_slice
    row_pos_t                 pos;
    logic                     re;
    logic     [ChanAddrW-1:0] raddr;
    logic     [ChanAddrW-1:0] waddr;

    assign pos = a_rd_q[slice];
    assign re = loaded_i[pos.bank] && !form_issue_i
        && ((pos.depth != '0) || (pos.block != '0) || out_room_i);
    assign raddr = ChanAddrW'(((32'(pos.bank) * Layers) + 32'(pos.depth)) * Blocks
                              + 32'(pos.block));
    assign waddr = ChanAddrW'(((32'(a_wr_bank_i[slice]) * Layers) + 32'(a_wr_depth_i[slice]))
                              * Blocks + 32'(a_wr_block_i[slice]));

    pra_ram_1r1w #(
        .Depth (ChanDepth),
        .data_t(a_slice_t)
    ) u_a_ram (
        .clk_i  (clk_i),
        .we_i   (a_wr_valid_i[slice]),
        .waddr_i(waddr),
        .wdata_i(a_wr_data_i[slice*ASliceW+:ASliceW]),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(a_rdata_o[slice*ASliceW+:ASliceW])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  for (genvar slice = 0; slice < ASlices; slice++) begin : g_a_slice_checks
    a_slice_write_a :
    assert property (@(posedge clk_i) disable iff (in_reset)
        a_wr_valid_i[slice] == a_wr_valid_i[0]);

    a_slice_address_a :
    assert property (@(posedge clk_i) disable iff (in_reset)
        a_wr_valid_i[0] |-> a_wr_bank_i[slice] == a_wr_bank_i[0]
        && a_wr_depth_i[slice] == a_wr_depth_i[0] && a_wr_block_i[slice] == a_wr_block_i[0]);
  end
`endif

endmodule
