// One antenna lane of the precoder MAC, split out so that each lane is synthesized alone.
module pra_precode_lane #(
    localparam int unsigned ProdW = pra_pkg::PrecodeW + pra_pkg::SampleW,
    localparam int unsigned AccW = ProdW + 5  // two products, eight layers
) (
    input  logic                            clk_i,
    input  pra_pkg::pra_cplx_w_t            w_i,
    input  pra_pkg::pra_cplx16_t            x_i,
    input  logic                            acc_valid_i,  // products at the adder
    input  logic                            acc_first_i,  // first layer of an RE
    output logic signed          [AccW-1:0] acc_re_o,
    output logic signed          [AccW-1:0] acc_im_o
);

  typedef struct packed {
    logic signed [ProdW-1:0] rr;
    logic signed [ProdW-1:0] ii;
    logic signed [ProdW-1:0] ri;
    logic signed [ProdW-1:0] ir;
  } prod_t;

  // PRODUCTS
  prod_t prod_q;

  always_ff @(posedge clk_i) begin
    prod_q.rr <= ProdW'(w_i.re) * ProdW'(x_i.re);
    prod_q.ii <= ProdW'(w_i.im) * ProdW'(x_i.im);
    prod_q.ri <= ProdW'(w_i.re) * ProdW'(x_i.im);
    prod_q.ir <= ProdW'(w_i.im) * ProdW'(x_i.re);
  end

  // ACCUMULATION
  always_ff @(posedge clk_i) begin
    if (acc_valid_i) begin
      acc_re_o <= (acc_first_i ? '0 : acc_re_o) + AccW'(prod_q.rr) - AccW'(prod_q.ii);
      acc_im_o <= (acc_first_i ? '0 : acc_im_o) + AccW'(prod_q.ri) + AccW'(prod_q.ir);
    end
  end

endmodule
