// Normalization and table seed of one reciprocal square root input.
module pra_chol_seed #(
    localparam int unsigned InW = 48,
    localparam int unsigned ShiftW = 5
) (
    input  logic              clk_i,
    input  logic [   InW-1:0] x_i,      // never zero
    output logic [   InW-1:0] x_o,      // registered input
    output logic [ShiftW-1:0] shift_o,
    output logic [      31:0] mant_o,   // m >> 16, truncated
    output logic [      15:0] seed_o,
    output logic [      31:0] square_o  // seed squared
);

  // LEADING PAIR
  logic [ShiftW-1:0] lead;

  always_comb begin
    lead = '0;
    for (int unsigned bit_index = 0; bit_index < InW; bit_index++) begin
      if (x_i[bit_index]) begin
        lead = ShiftW'(bit_index >> 1);
      end
    end
  end

  // The table index is taken here, so the next stage holds only the table.
  logic [7:0] index_q;

  always_ff @(posedge clk_i) begin
    x_o <= x_i;
    shift_o <= lead;
    index_q <= 8'((x_i << (6'd46 - {lead, 1'b0})) >> (InW - 8));
  end

  // NORMALIZE AND LOOK UP
  assign mant_o = 32'((x_o << (6'd46 - {shift_o, 1'b0})) >> (InW - 32));

  pra_rsqrt_table u_table (
      .index_i (index_q),
      .seed_o  (seed_o),
      .square_o(square_o)
  );

endmodule
