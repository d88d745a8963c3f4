// One complex MAC lane of the Gram product, split out so that each lane is synthesized alone.
module pra_gram_lane #(
    localparam int unsigned ProdW = 2 * pra_pkg::SampleW
) (
    input  logic                             clk_i,
    input  pra_pkg::pra_cplx16_t             row_i,
    input  pra_pkg::pra_cplx16_t             col_i,
    output logic signed          [ProdW-1:0] rr_o,
    output logic signed          [ProdW-1:0] ii_o,
    output logic signed          [ProdW-1:0] ri_o,
    output logic signed          [ProdW-1:0] ir_o
);

  // PRODUCTS
  // The lane sums rr + ii and ri - ir are left to the first level of the
  // adder tree, which adds the four products of two lanes in one stage.
  always_ff @(posedge clk_i) begin
    rr_o <= row_i.re * col_i.re;
    ii_o <= row_i.im * col_i.im;
    ri_o <= row_i.re * col_i.im;
    ir_o <= row_i.im * col_i.re;
  end

endmodule
