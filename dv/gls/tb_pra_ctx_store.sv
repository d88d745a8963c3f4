// Gate-level reset test of the context store netlist.
`timescale 1ns / 10ps
module tb_pra_ctx_store;

  localparam int unsigned Engines = 4;
  localparam int unsigned Requests = Engines * 5;
  localparam int unsigned SlotW = 2;
  localparam int unsigned GroupW = 410;
  localparam int unsigned FactorW = 8 * 8 * 48;
  localparam int unsigned CountW = 5;
  localparam int unsigned RequestW = 5;
  localparam int unsigned ResponseW = 796;

  `include "gls_bench.svh"

  // DUT
  logic enable;
  logic load_valid;
  logic [GroupW-1:0] load_grp;
  logic [FactorW-1:0] load_l;
  logic [CountW-1:0] load_count;
  logic load_ready;
  logic [SlotW-1:0] load_slot;
  logic stall;
  logic [Engines-1:0] release_valid;
  logic [Engines*SlotW-1:0] release_slot;
  logic [Requests-1:0] req_valid;
  logic [Requests*RequestW-1:0] req;
  logic [Requests-1:0] req_ready;
  logic [Requests-1:0] rsp_valid;
  logic [ResponseW-1:0] rsp;

  pra_ctx_store dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable),
      .load_valid_i   (load_valid),
      .load_grp_i     (load_grp),
      .load_l_i       (load_l),
      .load_count_i   (load_count),
      .load_ready_o   (load_ready),
      .load_slot_o    (load_slot),
      .stall_o        (stall),
      .release_valid_i(release_valid),
      .release_slot_i (release_slot),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp)
  );

  task automatic drive_idle();
    load_valid = 1'b0;
    {load_grp, load_l, load_count} = `GLS_PAYLOAD;
    release_valid = '0;
    release_slot = `GLS_PAYLOAD;
    req_valid = '0;
    req = `GLS_PAYLOAD;
  endtask

  // The parent holds enable_i low in the first cycle after reset
  always @(posedge clk_i) enable <= rst_ni;

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(load_ready)
      `GLS_KNOWN(load_slot)
      `GLS_KNOWN(stall)
      `GLS_KNOWN(req_ready)
      `GLS_KNOWN(rsp_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(load_ready)
      `GLS_LOW(req_ready)
      `GLS_LOW(rsp_valid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_ctx_store");
  end

endmodule
