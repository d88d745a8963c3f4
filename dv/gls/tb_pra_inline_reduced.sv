// Gate-level reset and register test of the reduced top netlist.
`timescale 1ns / 10ps
`define GLS_INLINE_TOP pra_inline_reduced
module tb_pra_inline_reduced;

  localparam logic [31:0] BuildValue = 32'h0040_8210;  // 16 antennas, 2 engines
  localparam string TopName = "pra_inline_reduced";

  `include "gls_inline.svh"

endmodule
