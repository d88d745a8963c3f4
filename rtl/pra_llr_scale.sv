// LLR scaling, saturation and layer reordering into the output record.
module pra_llr_scale #(
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    localparam int unsigned DiffW = 39,
    localparam int unsigned Slots = pra_pkg::MaxBits
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic start_set_i,
    input logic [Slots-1:0][DiffW-1:0] diff_i,  // signed
    input logic [Slots-1:0] best_bits_i,
    // Vector parameters of both sets
    input pra_pkg::pra_scale_t [1:0] scale_i,
    input logic [1:0][pra_pkg::LayerW-1:0] n_layers_i,
    input logic [1:0][pra_pkg::MaxLayers-1:0][pra_pkg::BitCntW-1:0] offset_i,  // by depth
    input logic [1:0][pra_pkg::MaxLayers-1:0][3:0] bits_i,  // by depth
    input logic [1:0][pra_pkg::BitCntW-1:0] n_bits_i,
    input logic [1:0][pra_pkg::RobIdxW-1:0] tag_i,
    input logic [1:0][pra_pkg::SeqW-1:0] seq_i,
    input logic [1:0][pra_pkg::ReIdxW-1:0] re_i,
    input logic [1:0] last_i,
    output logic rec_valid_o,
    output rec_t rec_o,
    output logic rec_set_o
);

  import pra_pkg::*;

  localparam int unsigned Lanes = 8;  // slots of one depth
  localparam int unsigned SplitW = 20;
  localparam int unsigned HighW = DiffW - SplitW;
  localparam int unsigned PartW = HighW + ScaleMantW + 1;
  localparam int unsigned LowPartW = SplitW + ScaleMantW;
  localparam int unsigned ProductW = DiffW + ScaleMantW + 1;
  localparam int unsigned RoundW = ProductW + 2;
  localparam int unsigned ShiftW = RoundW + 8;
  localparam int MaxRight = 56;  // any larger right shift gives 0
  localparam int MaxLeft = 8;  // any larger left shift saturates

  // PASS CONTROL
  logic pass_active_q;
  logic pass_set_q;
  logic [LayerIdxW-1:0] pass_depth_q;
  logic pass_end;

  assign pass_end = (32'(pass_depth_q) + 1 >= 32'(n_layers_i[pass_set_q]));

  // The pass starts in the cycle of start_i, on the fresh differences.
  logic m0_valid;
  logic m0_set;
  logic [LayerIdxW-1:0] m0_depth;
  logic m0_end;

  assign m0_valid = start_i || pass_active_q;
  assign m0_set   = start_i ? start_set_i : pass_set_q;
  assign m0_depth = start_i ? '0 : pass_depth_q;
  assign m0_end   = (32'(m0_depth) + 1 >= 32'(n_layers_i[m0_set]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
      pass_set_q <= 1'b0;
      pass_depth_q <= '0;
    end else if (start_i) begin
      pass_active_q <= !m0_end;
      pass_set_q <= start_set_i;
      pass_depth_q <= LayerIdxW'(1);
    end else if (pass_active_q) begin
      pass_depth_q <= pass_depth_q + 1'b1;
      if (pass_end) begin
        pass_active_q <= 1'b0;
      end
    end
  end

  // M1: PARTIAL PRODUCTS
  logic m1_valid_q;
  logic m1_set_q;
  logic [LayerIdxW-1:0] m1_depth_q;
  logic m1_end_q;
  logic signed [PartW-1:0] m1_high_q[Lanes];
  logic [LowPartW-1:0] m1_low_q[Lanes];
  logic [Lanes-1:0] m1_best_q;

  always_ff @(posedge clk_i) begin
    if (m0_valid) begin
      m1_set_q   <= m0_set;
      m1_depth_q <= m0_depth;
      m1_end_q   <= m0_end;
      for (int j = 0; j < int'(Lanes); j++) begin
        logic [DiffW-1:0] d;
        d = diff_i[Lanes*m0_depth+j];
        m1_high_q[j] <= $signed(d[DiffW-1:SplitW]) * $signed({1'b0, scale_i[m0_set].mant});
        m1_low_q[j]  <= LowPartW'(d[SplitW-1:0]) * LowPartW'(scale_i[m0_set].mant);
        m1_best_q[j] <= best_bits_i[Lanes*m0_depth+j];
      end
    end
  end

  // M2: PRODUCT
  logic m2_valid_q;
  logic m2_set_q;
  logic [LayerIdxW-1:0] m2_depth_q;
  logic m2_end_q;
  logic signed [ProductW-1:0] m2_product_q[Lanes];
  logic [Lanes-1:0] m2_best_q;

  always_ff @(posedge clk_i) begin
    if (m1_valid_q) begin
      m2_set_q   <= m1_set_q;
      m2_depth_q <= m1_depth_q;
      m2_end_q   <= m1_end_q;
      m2_best_q  <= m1_best_q;
      for (int j = 0; j < int'(Lanes); j++) begin
        m2_product_q[j] <= (ProductW'(m1_high_q[j]) <<< SplitW) + $signed(ProductW'(m1_low_q[j]));
      end
    end
  end

  // M3: ROUNDING
  logic signed [ScaleExpW:0] shift[2];  // 15 - exp per set
  int right[2];
  int left[2];

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      shift[n] = (ScaleExpW + 1)'(15) - (ScaleExpW + 1)'(scale_i[n].exp);
      right[n] = (shift[n] > 0) ? ((int'(shift[n]) > MaxRight) ? MaxRight : int'(shift[n])) : 0;
      left[n]  = (shift[n] < 0) ? ((-int'(shift[n]) > MaxLeft) ? MaxLeft : -int'(shift[n])) : 0;
    end
  end

  logic m3_valid_q;
  logic m3_set_q;
  logic [LayerIdxW-1:0] m3_depth_q;
  logic m3_end_q;
  logic signed [RoundW-1:0] m3_rounded_q[Lanes];
  logic [Lanes-1:0] m3_best_q;

  always_ff @(posedge clk_i) begin
    if (m2_valid_q) begin
      m3_set_q   <= m2_set_q;
      m3_depth_q <= m2_depth_q;
      m3_end_q   <= m2_end_q;
      m3_best_q  <= m2_best_q;
      for (int j = 0; j < int'(Lanes); j++) begin
        if (right[m2_set_q] > 0) begin
          m3_rounded_q[j] <= RoundW'(m2_product_q[j]) + (RoundW'(1) <<< (right[m2_set_q] - 1));
        end else begin
          m3_rounded_q[j] <= RoundW'(m2_product_q[j]);
        end
      end
    end
  end

  // M4: SHIFT, SATURATE AND PLACE
  logic signed [LlrW-1:0] m4_llr[Lanes];

  always_comb begin
    for (int j = 0; j < int'(Lanes); j++) begin
      logic signed [ShiftW-1:0] shifted;
      if (right[m3_set_q] > 0) begin
        shifted = ShiftW'(m3_rounded_q[j] >>> right[m3_set_q]);
      end else begin
        shifted = ShiftW'(m3_rounded_q[j]) <<< left[m3_set_q];
      end
      if (shifted > ShiftW'(127)) begin
        m4_llr[j] = 8'sd127;
      end else if (shifted < -ShiftW'(127)) begin
        m4_llr[j] = -8'sd127;
      end else begin
        m4_llr[j] = LlrW'(shifted);
      end
    end
  end

  logic [Slots-1:0] rec_best_q;  // best leaf bits in record order

  always_ff @(posedge clk_i) begin
    if (m3_valid_q) begin
      for (int p = 0; p < int'(Slots); p++) begin
        int lane;
        lane = p - int'(offset_i[m3_set_q][m3_depth_q]);
        if ((lane >= 0) && (lane < int'(bits_i[m3_set_q][m3_depth_q]))) begin
          rec_o.llr[p]  <= m4_llr[lane];
          rec_best_q[p] <= m3_best_q[lane];
        end else if (m3_depth_q == '0) begin
          rec_o.llr[p]  <= '0;
          rec_best_q[p] <= 1'b0;
        end
      end
      if (m3_depth_q == '0) begin
        rec_o.n_bits <= n_bits_i[m3_set_q];
        rec_o.tag <= tag_i[m3_set_q];
        rec_o.seq <= seq_i[m3_set_q];
        rec_o.re <= re_i[m3_set_q];
        rec_o.last <= last_i[m3_set_q];
      end
    end
    if (m3_valid_q && m3_end_q) begin
      rec_set_o <= m3_set_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q  <= 1'b0;
      m2_valid_q  <= 1'b0;
      m3_valid_q  <= 1'b0;
      rec_valid_o <= 1'b0;
    end else begin
      m1_valid_q  <= m0_valid;
      m2_valid_q  <= m1_valid_q;
      m3_valid_q  <= m2_valid_q;
      rec_valid_o <= m3_valid_q && m3_end_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // LLR signs against the best leaf, 0 allowed
  logic sign_ok;

  always_comb begin
    sign_ok = 1'b1;
    for (int p = 0; p < int'(Slots); p++) begin
      if (p < int'(rec_o.n_bits)) begin
        if (!rec_best_q[p] && rec_o.llr[p][LlrW-1]) begin
          sign_ok = 1'b0;
        end
        if (rec_best_q[p] && !rec_o.llr[p][LlrW-1] && (rec_o.llr[p] != '0)) begin
          sign_ok = 1'b0;
        end
      end
    end
  end

  llr_sign_a :
  assert property (@(posedge clk_i) disable iff (sva_off) rec_valid_o |-> sign_ok)
  else $error("pra_llr: LLR sign disagrees with the best leaf");

  start_idle_a :
  assert property (@(posedge clk_i) disable iff (sva_off) start_i |-> !pass_active_q)
  else $error("pra_llr_scale: pass started while one runs");
`endif

endmodule
