// Gate-level reset test of one PSK unit inside the extend netlist.
`timescale 1ns / 10ps
module tb_pra_psk;

  localparam int unsigned Slots = 3;
  localparam int unsigned SlotW = 2;
  localparam int unsigned Contexts = 4;
  localparam int unsigned ContextW = 31;
  localparam int unsigned SetupW = 90;
  localparam int unsigned QW = 50;
  localparam int unsigned ResultW = 43;

  `include "gls_bench.svh"

  // DUT
  // The extend run keeps its hierarchy, so the unit is a module of the
  // pra_extend netlist, named after its instance (unit A of PS block 0).
  logic [Slots-1:0] slot_todo;
  logic [Contexts*ContextW-1:0] ctx;
  logic [Slots*SetupW-1:0] setup;
  logic [Slots*QW-1:0] q;
  logic setup_done;
  logic [SlotW-1:0] setup_slot;
  logic result_valid;
  logic [ResultW-1:0] result;
  logic result_pop;

  \pra_psk$pra_extend.gen_ps[0].u_ps.u_psk_a dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_todo_i   (slot_todo),
      .ctx_i         (ctx),
      .setup_i       (setup),
      .q_i           (q),
      .setup_done_o  (setup_done),
      .setup_slot_o  (setup_slot),
      .result_valid_o(result_valid),
      .result_o      (result),
      .result_pop_i  (result_pop)
  );

  task automatic drive_idle();
    slot_todo = '0;
    result_pop = 1'b0;
    ctx = `GLS_PAYLOAD;
    setup = `GLS_PAYLOAD;
    q = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(setup_done)
      `GLS_KNOWN(setup_slot)
      `GLS_KNOWN(result_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(setup_done)
      `GLS_LOW(result_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_psk");
  end

endmodule
