// One lane of the substitution sum, split out so that each lane is synthesized alone.
module pra_chol_subst_lane #(
    localparam int unsigned XW  = 48,
    localparam int unsigned LpW = 33   // s2.30
) (
    input  logic                         clk_i,
    input  logic signed [  1:0][ XW-1:0] m_i,          // [im, re]
    input  logic signed [ XW:0]          m_sum_i,      // m.re + m.im
    input  logic signed [  1:0][LpW-1:0] l_i,          // [im, re]
    input  logic signed [LpW:0]          l_sum_i,      // l.re + l.im
    input  logic                         acc_valid_i,  // products of a term at the adder
    input  logic                         acc_first_i,
    input  logic                         done_i,       // sum of the row complete
    output logic signed [  1:0][ XW-1:0] v_o           // rnd(acc, 30), saturated
);

  localparam int unsigned AccW = XW + LpW + 5;
  localparam logic signed [AccW-1:0] WideMax = {{(AccW - XW + 1) {1'b0}}, {(XW - 1) {1'b1}}};
  localparam logic signed [AccW-1:0] WideMin = {{(AccW - XW + 1) {1'b1}}, {(XW - 1) {1'b0}}};

  typedef logic signed [2:0][1:0][34:0] parts_t;  // [m chunk][l' chunk]

  function automatic logic signed [16:0] chunk_m(logic signed [XW:0] value, int unsigned index);
    if (index == 2) return value[48:32];
    return $signed({1'b0, value[16*index+:16]});
  endfunction

  function automatic logic signed [16:0] chunk_l(logic signed [LpW-1:0] value, int unsigned index);
    if (index == 1) return value[32:16];
    return $signed({1'b0, value[15:0]});
  endfunction

  // The top chunk of a sum of two L' parts has 18 bits
  function automatic logic signed [17:0] chunk_pair(logic signed [LpW:0] value, int unsigned index);
    if (index == 1) return value[33:16];
    return $signed({2'b00, value[15:0]});
  endfunction

  function automatic parts_t partials(logic signed [XW:0] m, logic signed [LpW-1:0] l);
    parts_t result;
    for (int unsigned mc = 0; mc < 3; mc++) begin
      for (int unsigned lc = 0; lc < 2; lc++) begin
        result[mc][lc] = chunk_m(m, mc) * chunk_l(l, lc);
      end
    end
    return result;
  endfunction

  function automatic parts_t pair_partials(logic signed [XW:0] m, logic signed [LpW:0] l);
    parts_t result;
    for (int unsigned mc = 0; mc < 3; mc++) begin
      for (int unsigned lc = 0; lc < 2; lc++) begin
        result[mc][lc] = chunk_m(m, mc) * chunk_pair(l, lc);
      end
    end
    return result;
  endfunction

  function automatic logic signed [AccW-1:0] product(parts_t part);
    return ((AccW'($signed(part[1][1])) <<< 32) | AccW'(part[0][0][31:0])) +
        ((AccW'($signed(part[2][1])) <<< 48) | (AccW'(part[1][0][31:0]) << 16)) +
        (AccW'($signed(part[0][1])) <<< 16) + (AccW'($signed(part[2][0])) <<< 32);
  endfunction

  // PARTIAL PRODUCTS
  // A complex term takes three real products, rr = m.re l.re, ii = m.im l.im
  // and mixed = (m.re + m.im)(l.re + l.im), with re = rr - ii and
  // im = mixed - rr - ii.
  parts_t part_q[3];  // [rr, ii, mixed]

  always_ff @(posedge clk_i) begin
    part_q[0] <= partials((XW + 1)'($signed(m_i[0])), l_i[0]);
    part_q[1] <= partials((XW + 1)'($signed(m_i[1])), l_i[1]);
    part_q[2] <= pair_partials(m_sum_i, l_sum_i);
  end

  // PRODUCTS
  logic signed [AccW-1:0] prod_q[3];

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < 3; index++) begin
      prod_q[index] <= product(part_q[index]);
    end
  end

  // ACCUMULATION
  logic signed [AccW-1:0] acc_q[2];

  always_ff @(posedge clk_i) begin
    if (acc_valid_i) begin
      logic signed [AccW-1:0] base_re;
      logic signed [AccW-1:0] base_im;
      base_re = acc_first_i ? '0 : acc_q[0];
      base_im = acc_first_i ? '0 : acc_q[1];
      acc_q[0] <= base_re + prod_q[0] - prod_q[1];
      acc_q[1] <= base_im + prod_q[2] - prod_q[0] - prod_q[1];
    end
  end

  // ROUNDING
  always_ff @(posedge clk_i) begin
    if (done_i) begin
      for (int unsigned part = 0; part < 2; part++) begin
        logic signed [AccW-1:0] rounded;
        rounded = (acc_q[part] + (AccW'(1) <<< 29)) >>> 30;
        if (rounded > WideMax) begin
          rounded = WideMax;
        end else if (rounded < WideMin) begin
          rounded = WideMin;
        end
        v_o[part] <= rounded[XW-1:0];
      end
    end
  end

endmodule
