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

  localparam int unsigned Stages = 8;
  localparam int unsigned SeedW = 16;
  localparam int unsigned MantW = 32;
  localparam logic [YW:0] Three = 33'h0_c000_0000;  // 3.0 at 30 fraction bits

  typedef struct packed {
    logic [ShiftW-1:0] shift;
    logic [MantW-1:0]  mant;   // u0.32, truncated
    tag_t              tag;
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

  // NORMALIZE
  logic [ShiftW-1:0] lead;
  logic [InW-1:0] norm;  // low bits are dropped by the truncated mantissa

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < InW; bit_index++) begin
      if (x_i[bit_index]) begin
        lead = ShiftW'(bit_index >> 1);
      end
    end
    norm = x_i << (6'd46 - {lead, 1'b0});
  end

  logic [InW-MantW-1:0] unused_norm;
  assign unused_norm = norm[InW-MantW-1:0];

  side_t side_q[Stages];
  logic [7:0] index_q;

  always_ff @(posedge clk_i) begin
    index_q   <= norm[InW-1-:8];
    side_q[0] <= '{shift: lead, mant: norm[InW-1-:MantW], tag: tag_i};
    for (int unsigned stage = 1; stage < Stages; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  // SEED
  logic [SeedW-1:0] seed;
  logic [YW-1:0] seed_q;

  pra_rsqrt_table u_table (
      .index_i(index_q),
      .seed_o (seed)
  );

  always_ff @(posedge clk_i) begin
    seed_q <= {1'b0, seed, 15'd0};
  end

  // NEWTON STEPS
  logic [YW-1:0] y_in[2];
  logic [YW-1:0] y_sq_q[2];  // y carried beside the square
  logic [YW-1:0] y_b_q[2];
  logic [2*YW-1:0] square_q[2];
  logic [2*YW-1:0] b_q[2];
  logic [2*YW+1:0] yc_q[2];

  assign y_in[0] = seed_q;
  assign y_in[1] = YW'((yc_q[0] + (66'd1 << 30)) >> 31);

  for (genvar step = 0; step < 2; step++) begin : gen_step
    logic [YW-1:0] square;
    logic [YW:0] corr;
    logic [MantW-1:0] mant;

    assign mant   = side_q[2+3*step].mant;
    assign square = YW'((square_q[step] + (64'd1 << 29)) >> 30);
    assign corr   = Three - (YW + 1)'((b_q[step] + (64'd1 << 31)) >> 32);

    always_ff @(posedge clk_i) begin
      square_q[step] <= y_in[step] * y_in[step];
      y_sq_q[step] <= y_in[step];
      b_q[step] <= mant * square;
      y_b_q[step] <= y_sq_q[step];
      yc_q[step] <= y_b_q[step] * corr;
    end
  end

  assign y_o = YW'((yc_q[1] + (66'd1 << 30)) >> 31);
  assign shift_o = side_q[Stages-1].shift;
  assign tag_o = side_q[Stages-1].tag;

  // ASSERTIONS
`ifndef SYNTHESIS
  nonzero_input_a :
  assert property (@(posedge clk_i) valid_i |-> (x_i != '0))
  else $error("pra_rsqrt: zero input");
`endif

endmodule
