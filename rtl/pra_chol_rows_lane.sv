// One lane of the rank-one update, split out so that each lane is synthesized alone.
module pra_chol_rows_lane #(
    localparam int unsigned XW = 48
) (
    input  logic                       clk_i,
    input  logic signed [ 1:0][XW-1:0] a_i,       // [im, re]
    input  logic signed [ 1:0][XW-1:0] b_i,
    input  logic signed [XW:0]         a_sum_i,   // a.re + a.im
    input  logic signed [XW:0]         b_diff_i,  // b.re - b.im
    input  logic signed [ 1:0][XW-1:0] x_i,
    input  logic                       square_i,  // with the products, two cycles after a_i
    output logic signed [ 1:0][XW-1:0] x_o
);

  localparam int unsigned SumW = 2 * XW + 4;
  localparam int unsigned PairW = XW + 1;
  localparam logic signed [SumW-1:0] WideMax = {{(SumW - XW + 1) {1'b0}}, {(XW - 1) {1'b1}}};
  localparam logic signed [SumW-1:0] WideMin = {{(SumW - XW + 1) {1'b1}}, {(XW - 1) {1'b0}}};
  // X - rnd(s, 30) is (X 2^30 - s + 2^29 - 1) >> 30
  localparam logic [29:0] Half = 30'd536870911;

  typedef logic signed [2:0][2:0][33:0] parts_t;  // [a chunk][b chunk]
  typedef logic signed [4:0][SumW-1:0] terms_t;

  // Two unsigned 16-bit chunks and a signed top chunk of up to 17 bits
  function automatic logic signed [16:0] chunk(logic signed [PairW-1:0] value, int unsigned index);
    if (index == 2) return value[48:32];
    return $signed({1'b0, value[16*index+:16]});
  endfunction

  function automatic parts_t partials(logic signed [PairW-1:0] a, logic signed [PairW-1:0] b);
    parts_t result;
    for (int unsigned ac = 0; ac < 3; ac++) begin
      for (int unsigned bc = 0; bc < 3; bc++) begin
        result[ac][bc] = chunk(a, ac) * chunk(b, bc);
      end
    end
    return result;
  endfunction

  // Five aligned terms of one product. Clean unsigned partials share a term
  // with the signed partials two chunks above them.
  function automatic terms_t terms(parts_t part);
    terms_t result;
    result[0] = (SumW'($signed(part[2][2])) <<< 64) | (SumW'(part[1][1][31:0]) << 32) |
        SumW'(part[0][0][31:0]);
    result[1] = (SumW'($signed(part[1][2])) <<< 48) | (SumW'(part[0][1][31:0]) << 16);
    result[2] = (SumW'($signed(part[2][1])) <<< 48) | (SumW'(part[1][0][31:0]) << 16);
    result[3] = SumW'($signed(part[0][2])) <<< 32;
    result[4] = SumW'($signed(part[2][0])) <<< 32;
    return result;
  endfunction

  // PARTIAL PRODUCTS
  // Three real products: rr = a.re b.re, ii = a.im b.im and
  // mixed = (a.re + a.im)(b.re - b.im). The real part of a conj(b) is
  // rr + ii and the imaginary part is mixed - rr + ii, both exact. The sums
  // come in registered, because an add in front of the partials would not
  // fit the cycle.
  parts_t rr_q;
  parts_t ii_q;
  parts_t mixed_q;
  logic signed [1:0][XW-1:0] x_q;

  always_ff @(posedge clk_i) begin
    rr_q <= partials(PairW'($signed(a_i[0])), PairW'($signed(b_i[0])));
    ii_q <= partials(PairW'($signed(a_i[1])), PairW'($signed(b_i[1])));
    mixed_q <= partials(a_sum_i, b_diff_i);
    x_q <= x_i;
  end

  // PRODUCTS
  logic signed [2:0][SumW-1:0] product_q;  // [rr, ii, mixed]
  logic signed [1:0][  XW-1:0] x_late_q;

  always_ff @(posedge clk_i) begin
    terms_t rr;
    terms_t ii;
    terms_t mixed;
    rr = terms(rr_q);
    ii = terms(ii_q);
    mixed = terms(mixed_q);
    product_q[0] <= rr[0] + rr[1] + rr[2] + rr[3] + rr[4];
    product_q[1] <= ii[0] + ii[1] + ii[2] + ii[3] + ii[4];
    product_q[2] <= mixed[0] + mixed[1] + mixed[2] + mixed[3] + mixed[4];
    x_late_q <= x_q;
  end

  // SUBTRACT AND SATURATE
  always_comb begin
    for (int unsigned part = 0; part < 2; part++) begin
      logic signed [SumW-1:0] base;
      logic signed [SumW-1:0] value;
      base = SumW'($signed({x_late_q[part], Half}));
      if (part == 0) begin
        value = base - product_q[0] - product_q[1];
      end else if (square_i) begin
        value = base;
      end else begin
        value = base - product_q[2] + product_q[0] - product_q[1];
      end
      value = value >>> 30;
      if (value > WideMax) begin
        value = WideMax;
      end else if (value < WideMin) begin
        value = WideMin;
      end
      x_o[part] = value[XW-1:0];
    end
  end

endmodule
