// Single-port RAM wrapper with a one-cycle read and no write mask.
module pra_ram_1p #(
    parameter int unsigned Depth = 64,
    parameter type data_t = logic [87:0],
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic  [AddrW-1:0] addr_i,
    input  data_t             wdata_i,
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
    pra_ram_1p_asap7 #(
        .Depth(Depth),
        .Width($bits(data_t))
    ) u_macro (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : gen_model
    // Contents are not reset and the read data holds between reads. A write
    // returns no read data. Every user takes the read data in the cycle after
    // the read, so a macro that does not hold it gives the same results.
    data_t mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  addr_in_range_a :
  assert property (@(posedge clk_i) req_i |-> (32'(addr_i) < Depth))
  else $error("pra_ram_1p: address %0d out of range", addr_i);
`endif

endmodule
