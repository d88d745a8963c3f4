// Gate-level reset test of the egress netlist.
`timescale 1ns / 10ps
module tb_pra_egress;

  localparam int unsigned RecordW = 532;
  localparam int unsigned DataW = 256;
  localparam int unsigned KeepW = DataW / 8;

  `include "gls_bench.svh"

  // DUT
  logic rec_valid;
  logic [RecordW-1:0] rec;
  logic rec_ready;
  logic axis_tvalid;
  logic [DataW-1:0] axis_tdata;
  logic [KeepW-1:0] axis_tkeep;
  logic axis_tlast;
  logic axis_tready;

  pra_egress dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rec_valid_i(rec_valid),
      .rec_i      (rec),
      .rec_ready_o(rec_ready),
      .axis_req_o ({axis_tvalid, axis_tdata, axis_tkeep, axis_tlast}),
      .axis_rsp_i (axis_tready)
  );

  task automatic drive_idle();
    rec_valid = 1'b0;
    rec = `GLS_PAYLOAD;
    axis_tready = 1'b1;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(rec_ready)
      `GLS_KNOWN(axis_tvalid)
      `GLS_KNOWN(axis_tlast)
    end
    if (check_quiet) begin
      `GLS_LOW(rec_ready)
      `GLS_LOW(axis_tvalid)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    gls_finish("pra_egress");
  end

endmodule
