// The saturating helpers of pra_chol_pkg alone, for the M23 proof.
module pra_chol_sat_view (
    input  logic signed         [  pra_chol_pkg::XW:0] value_i,
    input  pra_chol_pkg::cplx_t                        pair_i,
    output logic signed         [pra_chol_pkg::XW-1:0] sat_o,
    output pra_chol_pkg::cplx_t                        conj_o
);

  // Every user of the package calls these two functions, so a proof on them
  // holds in pra_chol, pra_chol_column and pra_chol_matrix alike.
  assign sat_o  = pra_chol_pkg::sat_x(value_i);
  assign conj_o = pra_chol_pkg::conj(pair_i);

endmodule
