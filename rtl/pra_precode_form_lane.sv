// One antenna lane of the weight former products, split out so that each lane is synthesized alone.
module pra_precode_form_lane #(
    localparam int unsigned AW = pra_pkg::PrecodeW,
    localparam int unsigned ShiftW = 5,
    localparam int unsigned SquareW = 2 * AW - 1
) (
    input logic clk_i,

    // Operands
    input logic                 pass_b_i,  // A from H, else conj(B)
    input pra_pkg::pra_cplx16_t h_i,
    input pra_pkg::pra_cplx_w_t b_i,
    input pra_pkg::pra_cplx_m_t m_i,

    // Accumulation and rounding
    input  logic                              acc_valid_i,
    input  logic                              acc_first_i,
    input  logic                 [ShiftW-1:0] out_shift_i,      // with the accumulation
    input  logic                              out_symmetric_i,  // with the accumulation
    output pra_pkg::pra_cplx_w_t              out_o,

    // Norm squares of the rounded output
    output logic [SquareW-1:0] square_re_o,
    output logic [SquareW-1:0] square_im_o
);

  import pra_pkg::*;

  localparam int unsigned HiW = MW / 2;
  localparam int unsigned PartW = AW + HiW + 1;
  localparam int unsigned AccW = 56;  // eight complex terms

  typedef struct packed {
    logic signed [PartW-1:0] rr_hi;
    logic signed [PartW-1:0] rr_lo;
    logic signed [PartW-1:0] ii_hi;
    logic signed [PartW-1:0] ii_lo;
    logic signed [PartW-1:0] ri_hi;
    logic signed [PartW-1:0] ri_lo;
    logic signed [PartW-1:0] ir_hi;
    logic signed [PartW-1:0] ir_lo;
  } parts_t;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } acc_t;

  function automatic logic signed [AccW-1:0] round_shift(logic signed [AccW-1:0] value,
                                                         logic [ShiftW-1:0] shift);
    logic signed [AccW:0] sum;
    sum = (AccW + 1)'(value) + ((AccW + 1)'(1) << (shift - 1'b1));
    return AccW'(sum >>> shift);
  endfunction

  function automatic logic signed [AW-1:0] sat_w(logic signed [AccW-1:0] value, logic symmetric);
    logic signed [AccW-1:0] top;
    logic signed [AccW-1:0] bottom;
    top = AccW'((1 << (AW - 1)) - 1);
    bottom = symmetric ? -top : -(top + 1);
    if (value > top) begin
      return AW'(top);
    end else if (value < bottom) begin
      return AW'(bottom);
    end
    return AW'(value);
  endfunction

  // OPERAND SELECT
  // Each lane keeps its own copy of M, so that the products start from a
  // local flop and not from one register that drives all lanes.
  pra_cplx_w_t operand_a_q;
  pra_cplx_m_t operand_m_q;

  always_ff @(posedge clk_i) begin
    operand_m_q <= m_i;
    if (pass_b_i) begin
      operand_a_q.re <= AW'(h_i.re);
      operand_a_q.im <= AW'(h_i.im);
    end else begin
      operand_a_q.re <= b_i.re;
      operand_a_q.im <= -b_i.im;
    end
  end

  // PARTIAL PRODUCTS
  // M is split into a signed high half and an unsigned low half to keep
  // every product within 18 by 17 bits.
  parts_t parts_q;
  logic signed [HiW:0] m_re_hi;
  logic signed [HiW:0] m_re_lo;
  logic signed [HiW:0] m_im_hi;
  logic signed [HiW:0] m_im_lo;

  assign m_re_hi = (HiW + 1)'($signed(operand_m_q.re[MW-1:HiW]));
  assign m_re_lo = {1'b0, operand_m_q.re[HiW-1:0]};
  assign m_im_hi = (HiW + 1)'($signed(operand_m_q.im[MW-1:HiW]));
  assign m_im_lo = {1'b0, operand_m_q.im[HiW-1:0]};

  always_ff @(posedge clk_i) begin
    parts_q.rr_hi <= PartW'(operand_a_q.re) * PartW'(m_re_hi);
    parts_q.rr_lo <= PartW'(operand_a_q.re) * PartW'(m_re_lo);
    parts_q.ii_hi <= PartW'(operand_a_q.im) * PartW'(m_im_hi);
    parts_q.ii_lo <= PartW'(operand_a_q.im) * PartW'(m_im_lo);
    parts_q.ri_hi <= PartW'(operand_a_q.re) * PartW'(m_im_hi);
    parts_q.ri_lo <= PartW'(operand_a_q.re) * PartW'(m_im_lo);
    parts_q.ir_hi <= PartW'(operand_a_q.im) * PartW'(m_re_hi);
    parts_q.ir_lo <= PartW'(operand_a_q.im) * PartW'(m_re_lo);
  end

  // COMPLEX SUM
  acc_t sum_q;

  always_ff @(posedge clk_i) begin
    sum_q.re <= AccW'(((AccW'(parts_q.rr_hi) - AccW'(parts_q.ii_hi)) <<< HiW)
                      + AccW'(parts_q.rr_lo) - AccW'(parts_q.ii_lo));
    sum_q.im <= AccW'(((AccW'(parts_q.ri_hi) + AccW'(parts_q.ir_hi)) <<< HiW)
                      + AccW'(parts_q.ri_lo) + AccW'(parts_q.ir_lo));
  end

  // ACCUMULATION
  acc_t acc_q;

  always_ff @(posedge clk_i) begin
    if (acc_valid_i) begin
      if (acc_first_i) begin
        acc_q <= sum_q;
      end else begin
        acc_q.re <= acc_q.re + sum_q.re;
        acc_q.im <= acc_q.im + sum_q.im;
      end
    end
  end

  // ROUNDING
  // The shift is registered beside the accumulator to keep the pass select
  // out of the rounding path.
  logic [ShiftW-1:0] out_shift_q;
  logic out_symmetric_q;

  always_ff @(posedge clk_i) begin
    out_shift_q <= out_shift_i;
    out_symmetric_q <= out_symmetric_i;
  end

  always_ff @(posedge clk_i) begin
    out_o.re <= sat_w(round_shift(acc_q.re, out_shift_q), out_symmetric_q);
    out_o.im <= sat_w(round_shift(acc_q.im, out_shift_q), out_symmetric_q);
  end

  // SQUARES
  always_ff @(posedge clk_i) begin
    square_re_o <= SquareW'(out_o.re) * SquareW'(out_o.re);
    square_im_o <= SquareW'(out_o.im) * SquareW'(out_o.im);
  end

endmodule
