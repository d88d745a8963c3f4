// Lanes of the rank-one update X - rnd(a conj(b), 30), saturated, in three stages.
module pra_chol_rows #(
    parameter int unsigned Lanes = 8,
    parameter type tag_t = logic [13:0],  // row tag of pra_chol at eight layers
    localparam int unsigned XW = 48
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  valid_i,
    input  logic signed [Lanes-1:0][ 1:0][XW-1:0] a_i,       // [lane][im, re]
    input  logic signed [Lanes-1:0][ 1:0][XW-1:0] b_i,
    input  logic signed [Lanes-1:0][XW:0]         a_sum_i,   // a.re + a.im
    input  logic signed [Lanes-1:0][XW:0]         b_diff_i,  // b.re - b.im
    input  logic                                  square_i,  // a = b, imaginary part kept
    input  logic signed [Lanes-1:0][ 1:0][XW-1:0] x_i,
    input  tag_t                                  tag_i,
    output logic                                  valid_o,
    output logic signed [Lanes-1:0][ 1:0][XW-1:0] x_o,
    output tag_t                                  tag_o
);

  // CONTROL
  logic [1:0] valid_q;
  logic [1:0] square_q;
  tag_t tag_q[2];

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
    square_q <= {square_q[0], square_i};
  end

  assign valid_o = valid_q[1];
  assign tag_o   = tag_q[1];

  // LANES
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    pra_chol_rows_lane u_lane (
        .clk_i   (clk_i),
        .a_i     (a_i[lane]),
        .b_i     (b_i[lane]),
        .a_sum_i (a_sum_i[lane]),
        .b_diff_i(b_diff_i[lane]),
        .x_i     (x_i[lane]),
        .square_i(square_q[1]),
        .x_o     (x_o[lane])
    );
  end

endmodule
