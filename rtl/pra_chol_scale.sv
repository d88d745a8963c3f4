// Lanes that scale a column by a pivot root, rnd(v y, 16 + a), in three stages.
module pra_chol_scale #(
    parameter int unsigned Lanes = 8,
    parameter type tag_t = logic,
    localparam int unsigned XW = 48,
    localparam int unsigned YW = 32,
    localparam int unsigned ShiftW = 5
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic signed [ Lanes-1:0][1:0][XW-1:0] v_i,       // [lane][im, re]
    input  logic        [ Lanes-1:0]              negate_i,  // -rnd(v y) instead
    input  logic        [ Lanes-1:0]              narrow_i,  // saturate to 33 bits
    input  logic        [    YW-1:0]              y_i,
    input  logic        [ShiftW-1:0]              shift_i,
    input  tag_t                                  tag_i,
    output logic                                  valid_o,
    output logic signed [ Lanes-1:0][1:0][XW-1:0] u_o,
    output tag_t                                  tag_o
);

  localparam int unsigned SumW = XW + YW + 2;
  localparam int unsigned NarrowW = 33;
  localparam logic signed [SumW-1:0] WideMax = {{(SumW - XW + 1) {1'b0}}, {(XW - 1) {1'b1}}};
  localparam logic signed [SumW-1:0] WideMin = {{(SumW - XW + 1) {1'b1}}, {(XW - 1) {1'b0}}};
  localparam logic signed [SumW-1:0] NarrowMax = {
    {(SumW - NarrowW + 1) {1'b0}}, {(NarrowW - 1) {1'b1}}
  };
  localparam logic signed [SumW-1:0] NarrowMin = {
    {(SumW - NarrowW + 1) {1'b1}}, {(NarrowW - 1) {1'b0}}
  };

  // CONTROL
  logic [1:0] valid_q;
  tag_t tag_q[2];
  logic [ShiftW-1:0] shift_q[2];
  logic [Lanes-1:0] negate_q[2];
  logic [Lanes-1:0] narrow_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    tag_q[1] <= tag_q[0];
    shift_q[0] <= shift_i;
    shift_q[1] <= shift_q[0];
    negate_q[0] <= negate_i;
    negate_q[1] <= negate_q[0];
    narrow_q[0] <= narrow_i;
    narrow_q[1] <= narrow_q[0];
  end

  assign valid_o = valid_q[1];
  assign tag_o   = tag_q[1];

  // PARTIAL PRODUCTS
  // v splits into two unsigned chunks and a signed top chunk, y into two
  // unsigned chunks, so every partial is a 17 by 17 signed product.
  logic signed [Lanes-1:0][1:0][2:0][1:0][33:0] part_q;  // [lane][part][v chunk][y chunk]

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        for (int unsigned vc = 0; vc < 3; vc++) begin
          for (int unsigned yc = 0; yc < 2; yc++) begin
            logic signed [16:0] v_chunk;
            logic signed [16:0] y_chunk;
            v_chunk = (vc == 2) ? 17'($signed(v_i[lane][part][47:32])) :
                $signed({1'b0, v_i[lane][part][16*vc+:16]});
            y_chunk = $signed({1'b0, y_i[16*yc+:16]});
            part_q[lane][part][vc][yc] <= v_chunk * y_chunk;
          end
        end
      end
    end
  end

  // SUM AND ROUND
  // The two clean unsigned partials share one term with the top partials
  // above them. Negation flips every term and moves the rounding constant,
  // because -rnd(p, s) is (-p + 2^(s-1) - 1) >> s.
  logic signed [Lanes-1:0][1:0][SumW-1:0] sum_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        logic signed [SumW-1:0] term [4];
        logic signed [SumW-1:0] half;
        logic signed [SumW-1:0] flip;
        term[0] = (SumW'($signed(part_q[lane][part][1][1])) <<< 32) |
            SumW'(part_q[lane][part][0][0][31:0]);
        term[1] = (SumW'($signed(part_q[lane][part][2][1])) <<< 48) |
            (SumW'(part_q[lane][part][1][0][31:0]) << 16);
        term[2] = SumW'($signed(part_q[lane][part][0][1])) <<< 16;
        term[3] = SumW'($signed(part_q[lane][part][2][0])) <<< 32;
        half = SumW'(1) <<< (15 + shift_q[0]);
        flip = {SumW{negate_q[0][lane]}};
        sum_q[lane][part] <= (term[0] ^ flip) + (term[1] ^ flip) + (term[2] ^ flip)
            + (term[3] ^ flip) + (negate_q[0][lane] ? (half + SumW'(3)) : half);
      end
    end
  end

  // SHIFT AND SATURATE
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        logic signed [SumW-1:0] value;
        logic signed [SumW-1:0] high;
        logic signed [SumW-1:0] low;
        value = $signed(sum_q[lane][part]) >>> (16 + shift_q[1]);
        high  = narrow_q[1][lane] ? NarrowMax : WideMax;
        low   = narrow_q[1][lane] ? NarrowMin : WideMin;
        if (value > high) begin
          value = high;
        end else if (value < low) begin
          value = low;
        end
        u_o[lane][part] = value[XW-1:0];
      end
    end
  end

endmodule
