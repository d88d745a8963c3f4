// Per-group radius, segment step, scaled noise and LLR scale of the factorization.
module pra_chol_scalars (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       start_i,
    input  logic                [ pra_pkg::AlphaW-1:0] alpha_i,
    input  logic                [    pra_pkg::RxW-1:0] n_rx_i,
    input  logic                [    pra_pkg::N0W-1:0] n0_i,
    input  logic                [  pra_pkg::GainW-1:0] gain_i,
    input  logic                [   pra_pkg::SegW-1:0] segments_i,
    input  logic signed         [   pra_pkg::ExpW-1:0] exp_i,
    input  logic                                       rsqrt_valid_i,
    input  logic                [                31:0] rsqrt_y_i,
    input  logic                [                 4:0] rsqrt_shift_i,
    output logic                                       done_o,
    output logic                [pra_pkg::MetricW-1:0] n0_scaled_o,
    output logic                [pra_pkg::MetricW-1:0] radius_o,
    output logic                [pra_pkg::MetricW-1:0] seg_step_o,
    output pra_pkg::pra_scale_t                        llr_scale_o
);

  import pra_pkg::*;

  localparam int unsigned ProductW = AlphaW + RxW + N0W;
  localparam int unsigned WideW = ProductW + 32;
  localparam logic [MetricW-1:0] MetricMax = '1;

  logic [AlphaW-1:0] alpha_q;
  logic [RxW-1:0] rx_q;
  logic [N0W-1:0] n0_q;
  logic [GainW-1:0] gain_q;
  logic [SegW-1:0] segments_q;
  logic signed [ExpW-1:0] exp_q;
  logic [3:0] radius_valid_q;
  logic [1:0] scale_valid_q;
  logic scale_done_q;
  logic step_done_q;

  // CONTROL
  logic scale_now;

  assign scale_now = rsqrt_valid_i || (start_i && ((n0_i == '0) || (gain_i == '0)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      radius_valid_q <= '0;
      scale_valid_q <= '0;
      scale_done_q <= 1'b0;
      step_done_q <= 1'b0;
    end else begin
      radius_valid_q <= {radius_valid_q[2:0], start_i};
      scale_valid_q  <= {scale_valid_q[0], scale_now};
      if (start_i) begin
        scale_done_q <= 1'b0;
        step_done_q  <= 1'b0;
      end else begin
        if (scale_valid_q[1]) begin
          scale_done_q <= 1'b1;
        end
        if (radius_valid_q[3]) begin
          step_done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = scale_done_q && step_done_q && !start_i;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      alpha_q <= alpha_i;
      rx_q <= n_rx_i;
      n0_q <= n0_i;
      gain_q <= gain_i;
      segments_q <= segments_i;
      exp_q <= exp_i;
    end
  end

  // SCALED NOISE
  // N0_s = rnd(n0, 16 - e) in metric units, shifted either way by the exponent.
  function automatic logic [WideW-1:0] round_shift(logic [WideW-1:0] value, int shift);
    if (shift > 0) begin
      return (value + (WideW'(1) << (shift - 1))) >> shift;
    end
    return value << (-shift);
  endfunction

  function automatic logic [MetricW-1:0] clamp_metric(logic [WideW-1:0] value);
    return (value > WideW'(MetricMax)) ? MetricMax : MetricW'(value);
  endfunction

  // RADIUS AND STEP
  logic [AlphaW+RxW-1:0] alpha_rx_q;
  logic [ProductW-1:0] product_q;
  logic [MetricW+RecipW-1:0] step_product_q;

  always_ff @(posedge clk_i) begin
    if (radius_valid_q[0]) begin
      alpha_rx_q  <= alpha_q * rx_q;
      n0_scaled_o <= clamp_metric(round_shift(WideW'(n0_q), 16 - int'(exp_q)));
    end
    if (radius_valid_q[1]) begin
      product_q <= alpha_rx_q * n0_q;
    end
    if (radius_valid_q[2]) begin
      radius_o <= clamp_metric(round_shift(WideW'(product_q), 24 - int'(exp_q)));
    end
    if (radius_valid_q[3]) begin
      step_product_q <= radius_o * seg_recip(segments_q);
    end
  end

  assign seg_step_o = MetricW'((step_product_q + (1 << 15)) >> 16);

  // LLR SCALE
  // gain / N0_s = gain * y^2 * 2^(2 - 2a - e) with y 2^(14 - a) = 1 / sqrt(n0 2^-30)
  logic [63:0] square_q;
  logic [47:0] gain_square_q;
  logic [4:0] shift_q[2];
  logic [31:0] square;

  assign square = 32'((square_q + (64'd1 << 29)) >> 30);

  always_ff @(posedge clk_i) begin
    square_q <= rsqrt_y_i * rsqrt_y_i;
    shift_q[0] <= rsqrt_shift_i;
    gain_square_q <= gain_q * square;
    shift_q[1] <= shift_q[0];
  end

  logic [5:0] lead;
  logic [16:0] mant_wide;
  pra_scale_t scale;

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < 48; bit_index++) begin
      if (gain_square_q[bit_index]) begin
        lead = 6'(bit_index);
      end
    end
    // the product is at least 2^30, so the shift is always to the right
    mant_wide  = 17'((gain_square_q + (48'd1 << (lead - 6'd16))) >> (lead - 6'd15));
    scale.mant = mant_wide[15:0];
    scale.exp  = ScaleExpW'(int'(lead) - 28 - 2 * int'(shift_q[1]) - int'(exp_q));
    if (mant_wide[16]) begin
      scale.mant = 16'h8000;
      scale.exp  = ScaleExpW'(int'(lead) - 27 - 2 * int'(shift_q[1]) - int'(exp_q));
    end
    if (n0_q == '0) begin
      scale.mant = 16'hffff;
      scale.exp  = 8'sd127;
    end else if (gain_q == '0) begin
      scale = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q[1]) begin
      llr_scale_o <= scale;
    end
  end

endmodule
