// Bit labels and MMSE-corrected metric of one leaf.
module pra_llr_leaf #(
    parameter type path_t = pra_pkg::pra_path_t,
    localparam int unsigned GammaW = 38,
    localparam int unsigned BiasSumW = 36
) (
    input logic clk_i,
    // Linted on its own, this module shows the assertion disable as a
    // synchronous use of the reset, which it is not in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic valid_i,
    input path_t path_i,
    input logic [pra_pkg::LayerW-1:0] n_layers_i,
    input pra_pkg::pra_qam_e [pra_pkg::MaxLayers-1:0] qam_i,  // by depth
    input logic [pra_pkg::MaxLayers-1:0][pra_pkg::MetricW-1:0] bias_i,
    output logic valid_o,
    output logic signed [GammaW-1:0] gamma_o,
    output logic [BiasSumW-1:0] bias_sum_o,
    output logic [pra_pkg::MaxBits-1:0] bits_o  // slot 8 * depth + bit
);

  import pra_pkg::*;

  localparam int unsigned SquareW = 9;  // at most 2 * 15^2
  localparam int unsigned ProductW = MetricW + SquareW;
  localparam int unsigned HalfSumW = ProductW + 2;

  // Sign bit and amplitude bits of one axis, TS 38.211 Gray labels
  function automatic logic [3:0] axis_bits(logic [3:0] index, pra_qam_e qam);
    logic signed [4:0] coord;
    logic [4:0] amplitude;
    logic [4:0] level;
    logic [3:0] bits;
    int unsigned axis_bits_count;
    coord = sym_coord(index);
    bits = '0;
    bits[0] = coord[4];
    amplitude = coord[4] ? 5'(-coord) : 5'(coord);
    axis_bits_count = 32'(qam) + 1;
    for (int k = 1; k < 4; k++) begin
      if (k < int'(axis_bits_count)) begin
        level = 5'(1 << (int'(axis_bits_count) - k));
        bits[k] = (amplitude > level);
        amplitude = bits[k] ? amplitude - level : level - amplitude;
      end
    end
    return bits;
  endfunction

  function automatic logic [SquareW-1:0] coord_square(logic [3:0] index);
    logic signed [4:0] coord;
    coord = sym_coord(index);
    return SquareW'(coord * coord);
  endfunction

  // B1: LABELS AND BIAS PRODUCTS
  logic b1_valid_q;
  logic [MetricW-1:0] b1_metric_q;
  logic [MaxLayers-1:0][ProductW-1:0] b1_product_q;
  logic [MaxBits-1:0] b1_bits_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      b1_metric_q <= path_i.metric;
      for (int t = 0; t < int'(MaxLayers); t++) begin
        logic [3:0] i_bits;
        logic [3:0] q_bits;
        logic [SquareW-1:0] square;
        i_bits = axis_bits(path_i.sym[t][7:4], qam_i[t]);
        q_bits = axis_bits(path_i.sym[t][3:0], qam_i[t]);
        for (int k = 0; k < 4; k++) begin
          b1_bits_q[8*t+2*k]   <= i_bits[k];
          b1_bits_q[8*t+2*k+1] <= q_bits[k];
        end
        square = coord_square(path_i.sym[t][7:4]) + coord_square(path_i.sym[t][3:0]);
        if (t < int'(n_layers_i)) begin
          b1_product_q[t] <= ProductW'(bias_i[t]) * ProductW'(square);
        end else begin
          b1_product_q[t] <= '0;
        end
      end
    end
  end

  // B2: TWO SUMS OF FOUR
  logic b2_valid_q;
  logic [MetricW-1:0] b2_metric_q;
  logic [1:0][HalfSumW-1:0] b2_sum_q;
  logic [MaxBits-1:0] b2_bits_q;

  always_ff @(posedge clk_i) begin
    if (b1_valid_q) begin
      b2_metric_q <= b1_metric_q;
      b2_bits_q   <= b1_bits_q;
      for (int h = 0; h < 2; h++) begin
        b2_sum_q[h] <= HalfSumW'(b1_product_q[4*h]) + HalfSumW'(b1_product_q[4*h+1]) +
            HalfSumW'(b1_product_q[4*h+2]) + HalfSumW'(b1_product_q[4*h+3]);
      end
    end
  end

  // B3: CORRECTED METRIC
  logic [BiasSumW-1:0] b3_bias_sum;
  assign b3_bias_sum = BiasSumW'(b2_sum_q[0]) + BiasSumW'(b2_sum_q[1]);

  always_ff @(posedge clk_i) begin
    if (b2_valid_q) begin
      bias_sum_o <= b3_bias_sum;
      gamma_o <= $signed(GammaW'(b2_metric_q)) - $signed(GammaW'(b3_bias_sum));
      bits_o <= b2_bits_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b2_valid_q <= 1'b0;
      valid_o <= 1'b0;
    end else begin
      b1_valid_q <= valid_i;
      b2_valid_q <= b1_valid_q;
      valid_o <= b2_valid_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  gamma_below_metric_a :
  assert property (@(posedge clk_i) disable iff (sva_off) valid_o |-> (gamma_o <= $signed(
      GammaW'({MetricW{1'b1}})
  )))
  else $error("pra_llr_leaf: corrected metric above the metric range");
`endif

endmodule
