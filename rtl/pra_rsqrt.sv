// Pipelined reciprocal square root with a seed table and two Newton steps.
module pra_rsqrt #(
    parameter type tag_t = logic [3:0],
    localparam int unsigned InW = 48,
    localparam int unsigned YW = 32,
    localparam int unsigned ShiftW = 5
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [   InW-1:0] x_i,
    input  tag_t              tag_i,
    output logic              valid_o,
    output logic [    YW-1:0] y_o,      // u2.30
    output logic [ShiftW-1:0] shift_o,
    output tag_t              tag_o
);

  // SEED
  logic [1:0] valid_q;
  tag_t tag_q[2];
  logic [InW-1:0] x_unused;
  logic [ShiftW-1:0] seed_shift;
  logic [31:0] seed_mant;
  logic [15:0] seed;
  logic [31:0] seed_square;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  pra_chol_seed u_seed (
      .clk_i   (clk_i),
      .x_i     (x_i),
      .x_o     (x_unused),
      .shift_o (seed_shift),
      .mant_o  (seed_mant),
      .seed_o  (seed),
      .square_o(seed_square)
  );

  logic [ShiftW-1:0] shift_q;
  logic [31:0] mant_q;
  logic [15:0] seed_q;
  logic [31:0] square_q;

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    tag_q[1] <= tag_q[0];
    shift_q  <= seed_shift;
    mant_q   <= seed_mant;
    seed_q   <= seed;
    square_q <= seed_square;
  end

  // NEWTON STEPS
  pra_chol_newton #(
      .tag_t(tag_t)
  ) u_newton (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (valid_q[1]),
      .mant_i  (mant_q),
      .seed_i  (seed_q),
      .square_i(square_q),
      .shift_i (shift_q),
      .tag_i   (tag_q[1]),
      .valid_o (valid_o),
      .y_o     (y_o),
      .shift_o (shift_o),
      .tag_o   (tag_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  nonzero_input_a :
  assert property (@(posedge clk_i) valid_i |-> (x_i != '0))
  else $error("pra_rsqrt: zero input");
`endif

endmodule
