// Shared complex multiplier array that forms A and applies it to the samples.
module pra_whiten_mac #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter int unsigned BankW = 2,
    parameter int unsigned WriteCopies = 3,  // one per A RAM slice
    localparam int unsigned Lanes = Cfg.mac_lanes,
    localparam int unsigned AW = 18,  // A entries, s1.16
    localparam int unsigned BlockW = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation, one cycle after issue
    input logic op_valid_i,
    input logic op_form_i,  // forming A
    input logic op_first_i,  // first term of a sum
    input logic op_last_i,  // last term of a sum
    input logic op_row_last_i,  // last depth of an RE
    input logic [BankW-1:0] op_bank_i,
    input logic [pra_pkg::LayerIdxW-1:0] op_depth_i,
    input logic [BlockW-1:0] op_block_i,
    input logic signed [pra_pkg::ExpW-1:0] op_exp_i,
    input logic [Lanes-1:0] lane_valid_i,
    input pra_pkg::pra_cplx_m_t m_i,
    input logic signed [Lanes-1:0][1:0][AW-1:0] a_i,  // [lane][im, re]
    input pra_pkg::pra_cplx16_t [Lanes-1:0] h_i,
    input pra_pkg::pra_cplx16_t [Lanes-1:0] y_i,

    // A row block
    output logic        [WriteCopies-1:0]                                 a_wr_valid_o,
    output logic        [WriteCopies-1:0][             BankW-1:0]         a_wr_bank_o,
    output logic        [WriteCopies-1:0][pra_pkg::LayerIdxW-1:0]         a_wr_depth_o,
    output logic        [WriteCopies-1:0][            BlockW-1:0]         a_wr_block_o,
    output logic signed [      Lanes-1:0][                   1:0][AW-1:0] a_wr_data_o,

    // z entry
    output logic                                          z_valid_o,
    output logic                 [pra_pkg::LayerIdxW-1:0] z_depth_o,
    output logic                                          z_end_o,    // completes the RE
    output pra_pkg::pra_cplx_z_t                          z_o
);

  import pra_pkg::*;

  localparam int unsigned PW = MW + SampleW;  // lane product
  localparam int unsigned ZSumW = 44;  // z sums over up to 64 antennas
  localparam int unsigned ShiftW = 6;  // z rounding shift, -3 to 28
  localparam int unsigned Quads = Lanes / 8;

  typedef struct packed {
    logic signed [PW-1:0] rr;
    logic signed [PW-1:0] ii;
    logic signed [PW-1:0] ri;
    logic signed [PW-1:0] ir;
  } prod_t;

  typedef struct packed {
    logic signed [ZSumW-1:0] im;
    logic signed [ZSumW-1:0] re;
  } zsum_t;

  typedef struct packed {
    logic                   form;
    logic                   first;
    logic                   last;
    logic                   row_last;
    logic [BankW-1:0]       bank;
    logic [LayerIdxW-1:0]   depth;
    logic [BlockW-1:0]      block;
    logic signed [ExpW-1:0] exp;
  } ctrl_t;

  typedef struct packed {
    logic                     first;
    logic                     last;
    logic                     row_last;
    logic [LayerIdxW-1:0]     depth;
    logic signed [ShiftW-1:0] shift;
  } zctrl_t;

  function automatic logic signed [ShiftW-1:0] z_shift(logic signed [ExpW-1:0] exp);
    return ShiftW'(12 - (int'(exp) >>> 1));
  endfunction

  function automatic logic signed [ZSumW-1:0] round_bias(logic signed [ShiftW-1:0] shift);
    return (shift > 0) ? (ZSumW'(1) << (int'(shift) - 1)) : '0;
  endfunction

  // The rounding bias is already in the sum.
  function automatic logic signed [ZW-1:0] scale_z(logic signed [ZSumW-1:0] sum,
                                                   logic signed [ShiftW-1:0] shift);
    logic signed [63:0] wide;
    if (shift > 0) begin
      wide = 64'(sum) >>> int'(shift);
    end else begin
      wide = 64'(sum) <<< (-int'(shift));
    end
    if (wide > 64'sd8388607) begin
      return ZW'(8388607);
    end else if (wide < -64'sd8388608) begin
      return ZW'(-8388608);
    end
    return ZW'(wide);
  endfunction

  ctrl_t op_ctrl;
  assign op_ctrl = '{
          form: op_form_i,
          first: op_first_i,
          last: op_last_i,
          row_last: op_row_last_i,
          bank: op_bank_i,
          depth: op_depth_i,
          block: op_block_i,
          exp: op_exp_i
      };

  // PIPELINE CONTROL
  logic  opnd_valid_q;
  ctrl_t opnd_ctrl_q;
  logic  prod_valid_q;
  ctrl_t prod_ctrl_q;
  logic  form_step;
  logic  acc_done_q;

  assign form_step = prod_valid_q && prod_ctrl_q.form;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_valid_q <= 1'b0;
      prod_valid_q <= 1'b0;
      acc_done_q   <= 1'b0;
    end else begin
      opnd_valid_q <= op_valid_i;
      prod_valid_q <= opnd_valid_q;
      acc_done_q   <= form_step && prod_ctrl_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      opnd_ctrl_q <= op_ctrl;
    end
    if (opnd_valid_q) begin
      prod_ctrl_q <= opnd_ctrl_q;
    end
  end

  // A ROW FIELDS
  logic [    BankW-1:0] acc_bank_q;
  logic [LayerIdxW-1:0] acc_depth_q;
  logic [   BlockW-1:0] acc_block_q;

  always_ff @(posedge clk_i) begin
    if (form_step) begin
      acc_bank_q  <= prod_ctrl_q.bank;
      acc_depth_q <= prod_ctrl_q.depth;
      acc_block_q <= prod_ctrl_q.block;
    end
  end

  // A WRITE COPIES
  // Every slice of the A RAM takes its write enable and address from its own
  // flops, so that no flop drives all 18 macros. The copies are unpacked and
  // carry keep, because Yosys merges flops that share their next state, and
  // it merged the bits of a packed copy even with keep.
  logic                 wr_valid_q[WriteCopies];
  logic [    BankW-1:0] wr_bank_q [WriteCopies];
  logic [LayerIdxW-1:0] wr_depth_q[WriteCopies];
  logic [   BlockW-1:0] wr_block_q[WriteCopies];

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int copy = 0; copy < WriteCopies; copy++) begin
        wr_valid_q[copy] <= 1'b0;
        wr_bank_q[copy]  <= '0;
        wr_depth_q[copy] <= '0;
        wr_block_q[copy] <= '0;
      end
    end else begin
      for (int copy = 0; copy < WriteCopies; copy++) begin
        wr_valid_q[copy] <= acc_done_q;
        if (acc_done_q) begin
          wr_bank_q[copy]  <= acc_bank_q;
          wr_depth_q[copy] <= acc_depth_q;
          wr_block_q[copy] <= acc_block_q;
        end
      end
    end
  end

  always_comb begin
    for (int copy = 0; copy < WriteCopies; copy++) begin
      a_wr_valid_o[copy] = wr_valid_q[copy];
      a_wr_bank_o[copy]  = wr_bank_q[copy];
      a_wr_depth_o[copy] = wr_depth_q[copy];
      a_wr_block_o[copy] = wr_block_q[copy];
    end
  end

  // MAC LANES
  // The operands are registered in the lane after the RAM read and the lane
  // masking, because the RAM output delay and a 32 x 16 product do not fit one
  // cycle at the slow corner. Lanes above n_rx enter as zero so that neither A
  // nor z sees them.
  prod_t [Lanes-1:0] prod_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    pra_whiten_lane #(
        .AW(AW)
    ) u_lane (
        .clk_i       (clk_i),
        .opnd_load_i (op_valid_i),
        .opnd_form_i (op_form_i),
        .opnd_keep_i (lane_valid_i[lane]),
        .m_i         (m_i),
        .a_i         (a_i[lane]),
        .h_i         (h_i[lane]),
        .y_i         (y_i[lane]),
        .prod_load_i (opnd_valid_q),
        .prod_rr_o   (prod_q[lane].rr),
        .prod_ii_o   (prod_q[lane].ii),
        .prod_ri_o   (prod_q[lane].ri),
        .prod_ir_o   (prod_q[lane].ir),
        .acc_step_i  (form_step),
        .acc_first_i (prod_ctrl_q.first),
        .acc_exp_i   (prod_ctrl_q.exp),
        .round_load_i(acc_done_q),
        .a_o         (a_wr_data_o[lane])
    );
  end

  // Z ADDER TREE
  logic                 pair_valid_q;
  zctrl_t               pair_ctrl_q;
  zsum_t  [Lanes/2-1:0] pair_q;
  logic                 quad_valid_q;
  zctrl_t               quad_ctrl_q;
  zsum_t  [  Quads-1:0] quad_q;
  logic                 block_valid_q;
  zctrl_t               block_ctrl_q;
  zsum_t                block_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q  <= 1'b0;
      quad_valid_q  <= 1'b0;
      block_valid_q <= 1'b0;
    end else begin
      pair_valid_q  <= prod_valid_q && !prod_ctrl_q.form;
      quad_valid_q  <= pair_valid_q;
      block_valid_q <= quad_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q && !prod_ctrl_q.form) begin
      pair_ctrl_q <= '{
          first: prod_ctrl_q.first,
          last: prod_ctrl_q.last,
          row_last: prod_ctrl_q.row_last,
          depth: prod_ctrl_q.depth,
          shift: z_shift(prod_ctrl_q.exp)
      };
      for (int pair = 0; pair < Lanes / 2; pair++) begin
        pair_q[pair].re <= ZSumW'(prod_q[2*pair].rr) - ZSumW'(prod_q[2*pair].ii)
            + ZSumW'(prod_q[2*pair+1].rr) - ZSumW'(prod_q[2*pair+1].ii);
        pair_q[pair].im <= ZSumW'(prod_q[2*pair].ri) + ZSumW'(prod_q[2*pair].ir)
            + ZSumW'(prod_q[2*pair+1].ri) + ZSumW'(prod_q[2*pair+1].ir);
      end
    end

    if (pair_valid_q) begin
      quad_ctrl_q <= pair_ctrl_q;
      for (int quad = 0; quad < Quads; quad++) begin
        quad_q[quad].re <= pair_q[4*quad].re + pair_q[4*quad+1].re
            + pair_q[4*quad+2].re + pair_q[4*quad+3].re;
        quad_q[quad].im <= pair_q[4*quad].im + pair_q[4*quad+1].im
            + pair_q[4*quad+2].im + pair_q[4*quad+3].im;
      end
    end

    if (quad_valid_q) begin
      zsum_t total;
      total = '0;
      for (int quad = 0; quad < Quads; quad++) begin
        total.re = total.re + quad_q[quad].re;
        total.im = total.im + quad_q[quad].im;
      end
      block_ctrl_q <= quad_ctrl_q;
      block_q      <= total;
    end
  end

  // Z BLOCK ACCUMULATION
  // The rounding bias enters with the first block of a row, which leaves only
  // the shift and the saturation behind the sum register.
  logic                        sum_valid_q;
  logic        [LayerIdxW-1:0] sum_depth_q;
  logic                        sum_end_q;
  logic signed [   ShiftW-1:0] sum_shift_q;
  zsum_t                       sum_q;
  zsum_t                       sum_base;

  assign sum_base.re = block_ctrl_q.first ? round_bias(block_ctrl_q.shift) : sum_q.re;
  assign sum_base.im = block_ctrl_q.first ? round_bias(block_ctrl_q.shift) : sum_q.im;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      sum_depth_q <= '0;
      sum_end_q   <= 1'b0;
    end else begin
      sum_valid_q <= block_valid_q && block_ctrl_q.last;
      if (block_valid_q) begin
        sum_depth_q <= block_ctrl_q.depth;
        sum_end_q   <= block_ctrl_q.row_last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_valid_q) begin
      sum_shift_q <= block_ctrl_q.shift;
      sum_q.re    <= sum_base.re + block_q.re;
      sum_q.im    <= sum_base.im + block_q.im;
    end
  end

  // Z ROUNDING
  assign z_valid_o = sum_valid_q;
  assign z_depth_o = sum_depth_q;
  assign z_end_o = sum_end_q;
  assign z_o.re = scale_z(sum_q.re, sum_shift_q);
  assign z_o.im = scale_z(sum_q.im, sum_shift_q);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  initial begin
    if (Lanes != StreamLanes) begin
      $fatal(1, "pra_whiten_mac: mac_lanes must equal the stream lanes");
    end
  end

  exp_even_a :
  assert property (@(posedge clk_i) disable iff (in_reset) op_valid_i |-> !op_exp_i[0]);

  form_sum_closed_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      op_valid_i && op_form_i && !op_last_i |=> op_valid_i && op_form_i && !op_first_i);
`endif

endmodule
