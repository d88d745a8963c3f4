// Gate-level reset and register test of the full inline top netlist.
`timescale 1ns / 10ps
`define GLS_INLINE_TOP pra_inline
module tb_pra_inline;

  localparam logic [31:0] BuildValue = 32'h0040_8440;  // 64 antennas, 4 engines
  localparam string TopName = "pra_inline";

  `include "gls_inline.svh"

endmodule
