// Wide working format of the factorization and its saturating helpers.
package pra_chol_pkg;

  localparam int unsigned XW = 48;  // s17.30
  localparam logic signed [XW:0] WideMax = {2'b00, {(XW - 1) {1'b1}}};
  localparam logic signed [XW:0] WideMin = {2'b11, {(XW - 1) {1'b0}}};

  typedef logic signed [1:0][XW-1:0] cplx_t;  // [im, re]

  function automatic logic signed [XW-1:0] sat_x(logic signed [XW:0] value);
    if (value > WideMax) return WideMax[XW-1:0];
    if (value < WideMin) return WideMin[XW-1:0];
    return value[XW-1:0];
  endfunction

  function automatic cplx_t conj(cplx_t value);
    cplx_t result;
    result[0] = value[0];
    result[1] = sat_x(-(XW + 1)'($signed(value[1])));
    return result;
  endfunction

endpackage
