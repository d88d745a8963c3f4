// Two Newton steps of the reciprocal square root from a normalized seed.
module pra_chol_newton #(
    parameter type tag_t = logic,
    localparam int unsigned YW = 32,
    localparam int unsigned ShiftW = 5
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [      31:0] mant_i,
    input  logic [      15:0] seed_i,
    input  logic [      31:0] square_i,
    input  logic [ShiftW-1:0] shift_i,
    input  tag_t              tag_i,
    output logic              valid_o,
    output logic [    YW-1:0] y_o,       // u2.30
    output logic [ShiftW-1:0] shift_o,
    output tag_t              tag_o
);

  localparam int unsigned Stages = 10;
  localparam int unsigned CorrW = YW + 1;
  localparam int unsigned WideW = 2 * YW + 3;
  // 3 * 2^62 + 2^31 - 1, so (Corr - b) >>> 32 is 3.0 minus b rounded at bit 32
  localparam logic signed [WideW-1:0] Corr = (WideW'(3) << 62) + (WideW'(1) << 31) - WideW'(1);

  typedef struct packed {
    logic [ShiftW-1:0] shift;
    logic [31:0]       mant;
    logic [15:0]       seed;
    logic [YW-1:0]     y;
  } side_t;

  // CONTROL
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[Stages-1];

  side_t side_q[Stages];
  logic [3:0][31:0] b0_q;
  logic [CorrW-1:0] c0_q;
  logic [2:0][31:0] t_c_q;
  logic [YW-1:0] y1_q;
  logic [2:0][31:0] sq_q;
  logic [YW-1:0] sq1_q;
  logic [3:0][31:0] b1_q;
  logic [CorrW-1:0] c1_q;
  logic [4:0][31:0] y_c_q;

  always_ff @(posedge clk_i) begin
    side_q[0] <= '{shift: shift_i, mant: mant_i, seed: seed_i, y: '0};
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
    side_q[4].y <= y1_q;
  end

  // The tag is read with valid_o only, but it is reset so that it is known
  // after a reset shorter than the pipeline.
  tag_t tag_q[Stages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < Stages; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= tag_i;
      for (int unsigned stage = 1; stage < Stages; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  function automatic logic [CorrW-1:0] corr_sum(logic [3:0][31:0] part);
    logic signed [WideW-1:0] sum;
    sum = Corr - WideW'(part[0]) - (WideW'(part[1]) << 16) - (WideW'(part[2]) << 16)
        - (WideW'(part[3]) << 32);
    return CorrW'(sum >>> 32);
  endfunction

  // STEP 1
  // The seed is T << 15, so its square is the tabled T^2 and y c rounds at bit 16.

  always_ff @(posedge clk_i) begin
    b0_q[0] <= mant_i[15:0] * square_i[15:0];
    b0_q[1] <= mant_i[15:0] * square_i[31:16];
    b0_q[2] <= mant_i[31:16] * square_i[15:0];
    b0_q[3] <= mant_i[31:16] * square_i[31:16];

    c0_q <= corr_sum(b0_q);

    t_c_q[0] <= side_q[1].seed * c0_q[15:0];
    t_c_q[1] <= side_q[1].seed * c0_q[31:16];
    t_c_q[2] <= c0_q[CorrW-1] ? 32'(side_q[1].seed) : '0;

    y1_q <= YW'((50'(t_c_q[0]) + (50'(t_c_q[1]) << 16) + (50'(t_c_q[2]) << 32) + 50'd32768) >> 16);
  end

  // STEP 2

  always_ff @(posedge clk_i) begin
    sq_q[0] <= y1_q[15:0] * y1_q[15:0];
    sq_q[1] <= y1_q[15:0] * y1_q[31:16];
    sq_q[2] <= y1_q[31:16] * y1_q[31:16];

    sq1_q <= YW'((64'(sq_q[0]) + (64'(sq_q[1]) << 17) + (64'(sq_q[2]) << 32) + 64'd536870912) >> 30);

    b1_q[0] <= side_q[5].mant[15:0] * sq1_q[15:0];
    b1_q[1] <= side_q[5].mant[15:0] * sq1_q[31:16];
    b1_q[2] <= side_q[5].mant[31:16] * sq1_q[15:0];
    b1_q[3] <= side_q[5].mant[31:16] * sq1_q[31:16];

    c1_q <= corr_sum(b1_q);

    y_c_q[0] <= side_q[7].y[15:0] * c1_q[15:0];
    y_c_q[1] <= side_q[7].y[15:0] * c1_q[31:16];
    y_c_q[2] <= side_q[7].y[31:16] * c1_q[15:0];
    y_c_q[3] <= side_q[7].y[31:16] * c1_q[31:16];
    y_c_q[4] <= c1_q[CorrW-1] ? side_q[7].y : '0;

    y_o <= YW'((66'(y_c_q[0]) + (66'(y_c_q[1]) << 16) + (66'(y_c_q[2]) << 16) + (66'(y_c_q[3]) << 32)
        + (66'(y_c_q[4]) << 32) + 66'd1073741824) >> 31);
  end

  assign shift_o = side_q[Stages-1].shift;
  assign tag_o   = tag_q[Stages-1];

endmodule
