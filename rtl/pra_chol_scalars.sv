// Per-group radius, segment step, scaled noise, biases and LLR scale of the factorization.
module pra_chol_scalars #(
    parameter int unsigned Layers = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [pra_pkg::AlphaW-1:0] alpha_i,
    input logic [pra_pkg::RxW-1:0] n_rx_i,
    input logic [pra_pkg::N0W-1:0] n0_i,
    input logic [pra_pkg::GainW-1:0] gain_i,
    input logic [pra_pkg::SegW-1:0] segments_i,
    input logic signed [pra_pkg::ExpW-1:0] exp_i,
    input pra_pkg::pra_qam_e [Layers-1:0] qam_i,
    input logic square_valid_i,
    input logic [63:0] square_i,  // y^2 + 2^29
    input logic [4:0] shift_i,
    output logic done_o,
    output logic [pra_pkg::MetricW-1:0] n0_scaled_o,
    output logic [pra_pkg::MetricW-1:0] radius_o,
    output logic [pra_pkg::MetricW-1:0] seg_step_o,
    output logic [Layers-1:0][pra_pkg::MetricW-1:0] bias_o,  // by layer
    output pra_pkg::pra_scale_t llr_scale_o
);

  import pra_pkg::*;

  localparam int unsigned AlphaRxW = AlphaW + RxW;
  localparam int unsigned ProductW = AlphaRxW + N0W;
  localparam int unsigned WideW = ProductW + 32;
  localparam int unsigned RadiusStages = 7;
  localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam logic [MetricW-1:0] MetricMax = '1;

  logic [AlphaW-1:0] alpha_q;
  logic [RxW-1:0] rx_q;
  logic [N0W-1:0] n0_q;
  logic [GainW-1:0] gain_q;
  logic [SegW-1:0] segments_q;
  pra_qam_e [Layers-1:0] qam_q;
  logic signed [ExpW+1:0] n0_shift_q;  // 16 - e
  logic signed [ExpW+1:0] radius_shift_q;  // 24 - e
  logic signed [ScaleExpW-1:0] exp_base_q;  // -28 - e

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      alpha_q <= alpha_i;
      rx_q <= n_rx_i;
      n0_q <= n0_i;
      gain_q <= gain_i;
      segments_q <= segments_i;
      qam_q <= qam_i;
      n0_shift_q <= (ExpW + 2)'(16 - int'(exp_i));
      radius_shift_q <= (ExpW + 2)'(24 - int'(exp_i));
      exp_base_q <= ScaleExpW'(-28 - int'(exp_i));
    end
  end

  // rnd(v, s) for s > 0 and v << -s otherwise, in two steps
  function automatic logic [WideW-1:0] round_add(logic [WideW-1:0] value, int shift);
    if (shift > 0) begin
      return value + (WideW'(1) << (shift - 1));
    end
    return value;
  endfunction

  function automatic logic [WideW-1:0] shift(logic [WideW-1:0] value, int amount);
    return (amount > 0) ? (value >> amount) : (value << (-amount));
  endfunction

  function automatic logic [MetricW-1:0] clamp(logic [WideW-1:0] value);
    return (value > WideW'(MetricMax)) ? MetricMax : MetricW'(value);
  endfunction

  // CONTROL
  logic [RadiusStages-1:0] radius_valid_q;
  logic [IdxW:0] bias_count_q;
  logic [1:0] bias_valid_q;
  logic [2:0] scale_valid_q;
  logic radius_done_q;
  logic bias_done_q;
  logic scale_done_q;
  logic scale_now;

  assign scale_now = start_i && ((n0_i == '0) || (gain_i == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      radius_valid_q <= '0;
      bias_count_q <= '0;
      bias_valid_q <= '0;
      scale_valid_q <= '0;
      radius_done_q <= 1'b0;
      bias_done_q <= 1'b0;
      scale_done_q <= 1'b0;
    end else begin
      radius_valid_q <= {radius_valid_q[RadiusStages-2:0], start_i};
      scale_valid_q  <= {scale_valid_q[1:0], square_valid_i && !start_i};
      bias_valid_q   <= {bias_valid_q[0], (bias_count_q != '0) && !start_i};
      if (start_i) begin
        radius_done_q <= 1'b0;
        bias_done_q   <= 1'b0;
        scale_done_q  <= scale_now;
        bias_count_q  <= '0;
      end else begin
        if (radius_valid_q[RadiusStages-1]) begin
          radius_done_q <= 1'b1;
        end
        if (scale_valid_q[2]) begin
          scale_done_q <= 1'b1;
        end
        if (radius_valid_q[3]) begin
          bias_count_q <= (IdxW + 1)'(Layers);
        end else if (bias_count_q != '0) begin
          bias_count_q <= bias_count_q - 1'b1;
        end
        if (bias_valid_q[1] && !bias_valid_q[0] && (bias_count_q == '0)) begin
          bias_done_q <= 1'b1;
        end
      end
    end
  end

  assign done_o = radius_done_q && bias_done_q && scale_done_q && !start_i;

  // SCALED NOISE, RADIUS AND STEP
  // N0_s = rnd(n0, 16 - e), r = rnd(alpha n_rx n0, 24 - e), both clamped
  logic [AlphaRxW-1:0] alpha_rx_q;
  logic [WideW-1:0] n0_round_q;
  logic [WideW-1:0] n0_shifted_q;
  logic [3:0][31:0] product_part_q;
  logic [WideW-1:0] product_q;
  logic [WideW-1:0] radius_shifted_q;
  logic [2:0][MetricW+RecipW-1:0] step_part_q;

  always_ff @(posedge clk_i) begin
    if (radius_valid_q[0]) begin
      alpha_rx_q <= alpha_q * rx_q;
      n0_round_q <= round_add(WideW'(n0_q), int'(n0_shift_q));
    end
    if (radius_valid_q[1]) begin
      product_part_q[0] <= alpha_rx_q[15:0] * n0_q[15:0];
      product_part_q[1] <= alpha_rx_q[15:0] * n0_q[31:16];
      product_part_q[2] <= 32'(alpha_rx_q[AlphaRxW-1:16]) * n0_q[15:0];
      product_part_q[3] <= 32'(alpha_rx_q[AlphaRxW-1:16]) * n0_q[31:16];
      n0_shifted_q <= shift(n0_round_q, int'(n0_shift_q));
    end
    if (radius_valid_q[2]) begin
      product_q <= round_add(
          WideW'(product_part_q[0]) + (WideW'(product_part_q[1]) << 16)
          + (WideW'(product_part_q[2]) << 16) + (WideW'(product_part_q[3]) << 32),
          int'(radius_shift_q)
      );
      n0_scaled_o <= clamp(n0_shifted_q);
    end
    if (radius_valid_q[3]) begin
      radius_shifted_q <= shift(product_q, int'(radius_shift_q));
    end
    if (radius_valid_q[4]) begin
      radius_o <= clamp(radius_shifted_q);
    end
    if (radius_valid_q[5]) begin
      logic [RecipW-1:0] recip;
      recip = seg_recip(segments_q);
      step_part_q[0] <= radius_o[15:0] * recip[15:0];
      step_part_q[1] <= (MetricW + RecipW)'(radius_o[MetricW-1:16] * recip[15:0]) << 16;
      step_part_q[2] <= recip[16] ? ((MetricW + RecipW)'(radius_o) << 16) : '0;
    end
    if (radius_valid_q[6]) begin
      seg_step_o <= MetricW'((step_part_q[0] + step_part_q[1] + step_part_q[2] + 41'd32768) >> 16);
    end
  end

  // BIASES
  // N0_s c^2 per layer through one product, a layer a cycle
  function automatic logic [19:0] c2(pra_qam_e qam);
    unique case (qam)
      QamQpsk: return 20'd524288;
      Qam16:   return 20'd104858;
      Qam64:   return 20'd24966;
      default: return 20'd6168;
    endcase
  endfunction

  logic [IdxW-1:0] bias_next_q;
  logic [19:0] weight_q;
  logic [IdxW-1:0] weight_layer_q;
  logic [3:0][31:0] bias_part_q;
  logic [IdxW-1:0] bias_layer_q;

  always_ff @(posedge clk_i) begin
    if (radius_valid_q[3]) begin
      bias_next_q <= '0;
    end else if (bias_count_q != '0) begin
      bias_next_q <= bias_next_q + 1'b1;
    end
    weight_q <= c2(qam_q[bias_next_q]);
    weight_layer_q <= bias_next_q;
    bias_part_q[0] <= n0_scaled_o[15:0] * weight_q[15:0];
    bias_part_q[1] <= 32'(n0_scaled_o[MetricW-1:16]) * weight_q[15:0];
    bias_part_q[2] <= n0_scaled_o[15:0] * weight_q[19:16];
    bias_part_q[3] <= 32'(n0_scaled_o[MetricW-1:16]) * weight_q[19:16];
    bias_layer_q <= weight_layer_q;
    if (bias_valid_q[1]) begin
      bias_o[bias_layer_q] <= MetricW'((48'(bias_part_q[0]) + (48'(bias_part_q[1]) << 16)
          + (48'(bias_part_q[2]) << 16) + (48'(bias_part_q[3]) << 32) + 48'd524288) >> 20);
    end
  end

  // LLR SCALE
  // gain / N0_s = gain * y^2 * 2^(2 - 2a - e) with y 2^(14 - a) = 1 / sqrt(n0 2^-30)
  logic [31:0] square;
  logic [1:0][47:0] gain_part_q;
  logic [47:0] gain_square_q;
  logic [47:0] gain_round_q;
  logic [5:0] lead_q;
  logic [4:0] shift_q[3];
  logic [5:0] lead;

  assign square = 32'(square_i >> 30);

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < 48; bit_index++) begin
      if (gain_square_q[bit_index]) begin
        lead = 6'(bit_index);
      end
    end
  end

  // the product is at least 2^30, so the shift is always to the right
  always_ff @(posedge clk_i) begin
    gain_part_q[0] <= 48'(gain_q * square[15:0]);
    gain_part_q[1] <= 48'(gain_q * square[31:16]) << 16;
    shift_q[0] <= shift_i;
    gain_square_q <= gain_part_q[0] + gain_part_q[1];
    shift_q[1] <= shift_q[0];
    lead_q <= lead;
    gain_round_q <= gain_square_q + (48'd1 << (lead - 6'd16));
    shift_q[2] <= shift_q[1];
  end

  pra_scale_t scale;

  always_comb begin
    logic [16:0] mant_wide;
    mant_wide  = 17'(gain_round_q >> (lead_q - 6'd15));
    scale.mant = mant_wide[15:0];
    scale.exp  = ScaleExpW'(lead_q) - ScaleExpW'({shift_q[2], 1'b0}) + exp_base_q;
    if (mant_wide[16]) begin
      scale.mant = 16'h8000;
      scale.exp  = ScaleExpW'(lead_q) - ScaleExpW'({shift_q[2], 1'b0}) + exp_base_q + 8'sd1;
    end
    if (n0_q == '0) begin
      scale.mant = 16'hffff;
      scale.exp  = 8'sd127;
    end else if (gain_q == '0) begin
      scale = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q[2] || (start_i && scale_now)) begin
      llr_scale_o <= start_i ? special_scale(n0_i, gain_i) : scale;
    end
  end

  function automatic pra_scale_t special_scale(logic [N0W-1:0] n0, logic [GainW-1:0] gain);
    pra_scale_t result;
    result = '0;
    if (n0 == '0) begin
      result.mant = 16'hffff;
      result.exp  = 8'sd127;
    end else if (gain == '0) begin
      result = '0;
    end
    return result;
  endfunction

endmodule
