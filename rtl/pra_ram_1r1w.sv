// Two-port RAM wrapper with one write port, one read port and a one-cycle read.
module pra_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter type data_t = logic [63:0],
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic  [AddrW-1:0] waddr_i,
    input  data_t             wdata_i,
    input  logic              re_i,
    input  logic  [AddrW-1:0] raddr_i,
    output data_t             rdata_o
);

  // MACRO SELECTION
  // The flow defines PRA_ASAP7_MACROS and adds the macro tiling from syn/asap7.
  // Simulation, lint and elaboration always use the behavioral model.
`ifdef PRA_ASAP7_MACROS
  localparam bit UseMacro = (Depth * $bits(data_t)) > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
`ifdef PRA_ASAP7_MACROS
    pra_ram_1r1w_asap7 #(
        .Depth(Depth),
        .Width($bits(data_t))
    ) u_macro (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : gen_model
    // A read of the address written in the same cycle returns the old word.
    // The Liberty files of the register-file macro do not give this case.
    data_t mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  waddr_in_range_a :
  assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth))
  else $error("pra_ram_1r1w: write address %0d out of range", waddr_i);

  raddr_in_range_a :
  assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth))
  else $error("pra_ram_1r1w: read address %0d out of range", raddr_i);
`endif

endmodule
