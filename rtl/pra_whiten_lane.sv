// One complex MAC lane of the whitening multiplier array.
module pra_whiten_lane #(
    parameter  int unsigned AW   = 18,                // A entries, s1.16
    localparam int unsigned XW   = pra_pkg::MW,       // M or sign-extended A
    localparam int unsigned YW   = pra_pkg::SampleW,
    localparam int unsigned PW   = XW + YW,
    localparam int unsigned SumW = PW + 4             // A sums over up to 8 depths
) (
    input logic clk_i,

    // Operand load
    input logic                               opnd_load_i,
    input logic                               opnd_form_i,  // M times H, else A times y
    input logic                               opnd_keep_i,  // antenna below n_rx
    input pra_pkg::pra_cplx_m_t               m_i,
    input logic signed          [1:0][AW-1:0] a_i,          // [im, re]
    input pra_pkg::pra_cplx16_t               h_i,
    input pra_pkg::pra_cplx16_t               y_i,

    // Products
    input  logic                 prod_load_i,
    output logic signed [PW-1:0] prod_rr_o,
    output logic signed [PW-1:0] prod_ii_o,
    output logic signed [PW-1:0] prod_ri_o,
    output logic signed [PW-1:0] prod_ir_o,

    // A sum and rounding
    input  logic                                    acc_step_i,
    input  logic                                    acc_first_i,
    input  logic signed [pra_pkg::ExpW-1:0]         acc_exp_i,
    input  logic                                    round_load_i,
    output logic signed [              1:0][AW-1:0] a_o            // [im, re]
);

  import pra_pkg::*;

  function automatic logic signed [AW-1:0] round_a(logic signed [SumW-1:0] sum,
                                                   logic signed [ExpW-1:0] exp);
    int                 shift;
    logic signed [63:0] wide;
    shift = 22 - (int'(exp) >>> 1);
    wide  = (64'(sum) + (64'sd1 <<< (shift - 1))) >>> shift;
    if (wide > 64'sd131071) begin
      return AW'(131071);
    end else if (wide < -64'sd131072) begin
      return AW'(-131072);
    end
    return AW'(wide);
  endfunction

  // OPERANDS
  logic signed [1:0][XW-1:0] opnd_x_q;  // [im, re]
  logic signed [1:0][YW-1:0] opnd_y_q;  // [im, re]

  always_ff @(posedge clk_i) begin
    if (opnd_load_i) begin
      if (opnd_form_i) begin
        opnd_x_q[0] <= m_i.re;
        opnd_x_q[1] <= m_i.im;
        opnd_y_q[0] <= h_i.re;
        opnd_y_q[1] <= h_i.im;
      end else begin
        opnd_x_q[0] <= XW'($signed(a_i[0]));
        opnd_x_q[1] <= XW'($signed(a_i[1]));
        opnd_y_q[0] <= y_i.re;
        opnd_y_q[1] <= y_i.im;
      end
      if (!opnd_keep_i) begin
        opnd_y_q <= '0;
      end
    end
  end

  // PRODUCTS
  always_ff @(posedge clk_i) begin
    if (prod_load_i) begin
      prod_rr_o <= PW'($signed(opnd_x_q[0])) * PW'($signed(opnd_y_q[0]));
      prod_ii_o <= PW'($signed(opnd_x_q[1])) * PW'($signed(opnd_y_q[1]));
      prod_ri_o <= PW'($signed(opnd_x_q[0])) * PW'($signed(opnd_y_q[1]));
      prod_ir_o <= PW'($signed(opnd_x_q[1])) * PW'($signed(opnd_y_q[0]));
    end
  end

  // A ACCUMULATION
  // Each lane keeps a copy of the exponent to avoid driving the 64 rounding
  // shifters of the array from one flop.
  logic signed [SumW-1:0] term_re;
  logic signed [SumW-1:0] term_im;
  logic signed [SumW-1:0] acc_re_q;
  logic signed [SumW-1:0] acc_im_q;
  logic signed [ExpW-1:0] acc_exp_q;

  assign term_re = SumW'(prod_rr_o) - SumW'(prod_ii_o);
  assign term_im = SumW'(prod_ri_o) + SumW'(prod_ir_o);

  always_ff @(posedge clk_i) begin
    if (acc_step_i) begin
      acc_re_q  <= acc_first_i ? term_re : acc_re_q + term_re;
      acc_im_q  <= acc_first_i ? term_im : acc_im_q + term_im;
      acc_exp_q <= acc_exp_i;
    end
  end

  // A ROUNDING
  // The imaginary sum is negated before the rounding, because rounding half up
  // is not symmetric about zero.
  always_ff @(posedge clk_i) begin
    if (round_load_i) begin
      a_o[0] <= round_a(acc_re_q, acc_exp_q);
      a_o[1] <= round_a(-acc_im_q, acc_exp_q);
    end
  end

endmodule
