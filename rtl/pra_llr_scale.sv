// LLR scaling, saturation and layer reordering into the output record.
module pra_llr_scale #(
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    localparam int unsigned DiffW = 39,
    localparam int unsigned Slots = pra_pkg::MaxBits,
    localparam int unsigned Lanes = 8  // slots of one depth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic diff_valid_i,  // one depth a cycle
    input logic diff_set_i,
    input logic [pra_pkg::LayerIdxW-1:0] diff_depth_i,
    input logic diff_last_i,
    input logic [Lanes-1:0][DiffW-1:0] diff_i,  // signed
    input logic [Lanes-1:0] best_bits_i,
    // Vector parameters of both sets
    input pra_pkg::pra_scale_t [1:0] scale_i,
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

  localparam int unsigned SplitW = 20;
  localparam int unsigned HighW = DiffW - SplitW;
  localparam int unsigned PartW = HighW + ScaleMantW + 1;
  localparam int unsigned LowPartW = SplitW + ScaleMantW;
  localparam int unsigned ProductW = DiffW + ScaleMantW + 1;
  localparam int unsigned RoundW = ProductW + 2;
  localparam int unsigned ShiftW = RoundW + 8;
  localparam int MaxRight = 56;  // any larger right shift gives 0
  localparam int MaxLeft = 8;  // any larger left shift saturates

  // M1: PARTIAL PRODUCTS
  logic m1_valid_q;
  logic m1_set_q;
  logic [LayerIdxW-1:0] m1_depth_q;
  logic m1_end_q;
  logic signed [PartW-1:0] m1_high_q[Lanes];
  logic [LowPartW-1:0] m1_low_q[Lanes];
  logic [Lanes-1:0] m1_best_q;

  always_ff @(posedge clk_i) begin
    if (diff_valid_i) begin
      m1_set_q   <= diff_set_i;
      m1_depth_q <= diff_depth_i;
      m1_end_q   <= diff_last_i;
      m1_best_q  <= best_bits_i;
      for (int j = 0; j < int'(Lanes); j++) begin
        logic [DiffW-1:0] d;
        d = diff_i[j];
        m1_high_q[j] <= $signed(d[DiffW-1:SplitW]) * $signed({1'b0, scale_i[diff_set_i].mant});
        m1_low_q[j]  <= LowPartW'(d[SplitW-1:0]) * LowPartW'(scale_i[diff_set_i].mant);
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

  // SHIFT OF EACH SET
  // A left shift of up to 8 is folded into one arithmetic right shift of
  // the value moved up by 8, so each lane has a single shifter.
  localparam int unsigned AmountW = 7;
  logic signed [ScaleExpW:0] shift[2];  // 15 - exp per set
  logic [1:0][AmountW-1:0] amount;
  logic [RoundW-1:0] round_bit[2];

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      int right;
      int left;
      shift[n] = (ScaleExpW + 1)'(15) - (ScaleExpW + 1)'(scale_i[n].exp);
      right = (shift[n] > 0) ? ((int'(shift[n]) > MaxRight) ? MaxRight : int'(shift[n])) : 0;
      left = (shift[n] < 0) ? ((-int'(shift[n]) > MaxLeft) ? MaxLeft : -int'(shift[n])) : 0;
      amount[n] = AmountW'(MaxLeft + right - left);
      round_bit[n] = (right > 0) ? (RoundW'(1) <<< (right - 1)) : '0;
    end
  end

  // M3: ROUNDING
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
        m3_rounded_q[j] <= RoundW'(m2_product_q[j]) + round_bit[m2_set_q];
      end
    end
  end

  // M4: SHIFT, SATURATE AND PLACE
  logic [Lanes-1:0][LlrW-1:0] m4_llr;
  logic [Lanes-1:0] m4_lane_valid;
  logic [BitCntW-1:0] m4_offset;
  logic [Slots-1:0][LlrW-1:0] m4_placed_llr;
  logic [Slots-1:0] m4_placed_best;
  logic [Slots-1:0] m4_write;

  always_comb begin
    for (int j = 0; j < int'(Lanes); j++) begin
      logic signed [ShiftW-1:0] shifted;
      shifted = (ShiftW'(m3_rounded_q[j]) <<< MaxLeft) >>> amount[m3_set_q];
      if (shifted > ShiftW'(127)) begin
        m4_llr[j] = 8'sd127;
      end else if (shifted < -ShiftW'(127)) begin
        m4_llr[j] = -8'sd127;
      end else begin
        m4_llr[j] = LlrW'(shifted);
      end
      m4_lane_valid[j] = (j < int'(bits_i[m3_set_q][m3_depth_q]));
    end
    m4_offset = offset_i[m3_set_q][m3_depth_q];
    m4_placed_llr = (Slots * LlrW)'(m4_llr) << (LlrW * m4_offset);
    m4_placed_best = Slots'(m3_best_q) << m4_offset;
    m4_write = Slots'(m4_lane_valid) << m4_offset;
  end

  logic [Slots-1:0] rec_best_q;  // best leaf bits in record order

  always_ff @(posedge clk_i) begin
    if (m3_valid_q) begin
      for (int p = 0; p < int'(Slots); p++) begin
        if (m4_write[p]) begin
          rec_o.llr[p]  <= m4_placed_llr[p];
          rec_best_q[p] <= m4_placed_best[p];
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
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q  <= 1'b0;
      m2_valid_q  <= 1'b0;
      m3_valid_q  <= 1'b0;
      rec_valid_o <= 1'b0;
      rec_set_o   <= 1'b0;
    end else begin
      m1_valid_q  <= diff_valid_i;
      m2_valid_q  <= m1_valid_q;
      m3_valid_q  <= m2_valid_q;
      rec_valid_o <= m3_valid_q && m3_end_q;
      if (m3_valid_q && m3_end_q) begin
        rec_set_o <= m3_set_q;
      end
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

  depth_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      diff_valid_i && !diff_last_i |=> diff_valid_i && (diff_set_i == $past(
      diff_set_i
  )) && (diff_depth_i == $past(
      diff_depth_i
  ) + 1'b1))
  else $error("pra_llr_scale: depths out of order");
`endif

endmodule
