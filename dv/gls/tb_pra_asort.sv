// Gate-level reset test of the sorter netlist.
`timescale 1ns / 10ps
module tb_pra_asort;

  `include "gls_bench.svh"

  // DUT
  logic cfg_valid;
  logic cfg_ready;
  logic [55:0] cfg;
  logic child_valid;
  logic child_ready;
  logic [90:0] child;
  logic close_valid;
  logic [1:0] close_vid;
  logic [1:0][1:0] bank_owner;
  logic [1:0] bank_owned;
  logic [1:0] bank_open;
  logic [1:0] bank_readable;
  logic [1:0][4:0] bank_segments;
  logic [1:0][15:0][6:0] seg_count;
  logic [1:0] rd_req;
  logic [1:0] rd_bank;
  logic [1:0][3:0] rd_seg;
  logic [1:0][5:0] rd_index;
  logic [1:0][87:0] rd_data;
  logic [1:0] release_valid;
  logic [1:0] release_bank;
  logic drop;
  logic nearest_valid;
  logic [1:0] nearest_vid;
  logic [23:0] nearest_radius;
  logic [23:0] nearest_step;

  pra_asort dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_valid_i     (cfg_valid),
      .cfg_ready_o     (cfg_ready),
      .cfg_i           (cfg),
      .child_valid_i   (child_valid),
      .child_ready_o   (child_ready),
      .child_i         (child),
      .close_valid_i   (close_valid),
      .close_vid_i     (close_vid),
      .bank_owner_o    (bank_owner),
      .bank_owned_o    (bank_owned),
      .bank_open_o     (bank_open),
      .bank_readable_o (bank_readable),
      .bank_segments_o (bank_segments),
      .seg_count_o     (seg_count),
      .rd_req_i        (rd_req),
      .rd_bank_i       (rd_bank),
      .rd_seg_i        (rd_seg),
      .rd_index_i      (rd_index),
      .rd_data_o       (rd_data),
      .release_valid_i (release_valid),
      .release_bank_i  (release_bank),
      .drop_o          (drop),
      .nearest_valid_o (nearest_valid),
      .nearest_vid_o   (nearest_vid),
      .nearest_radius_o(nearest_radius),
      .nearest_step_o  (nearest_step)
  );

  task automatic drive_idle();
    cfg_valid = 1'b0;
    cfg = `GLS_PAYLOAD;
    child_valid = 1'b0;
    child = `GLS_PAYLOAD;
    close_valid = 1'b0;
    close_vid = `GLS_PAYLOAD;
    rd_req = '0;
    rd_bank = `GLS_PAYLOAD;
    rd_seg = `GLS_PAYLOAD;
    rd_index = `GLS_PAYLOAD;
    release_valid = '0;
    release_bank = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(cfg_ready)
      `GLS_KNOWN(child_ready)
      `GLS_KNOWN(bank_owner)
      `GLS_KNOWN(bank_owned)
      `GLS_KNOWN(bank_open)
      `GLS_KNOWN(bank_readable)
      `GLS_KNOWN(bank_segments)
      `GLS_KNOWN(seg_count)
      `GLS_KNOWN(drop)
      `GLS_KNOWN(nearest_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(cfg_ready)
      `GLS_LOW(child_ready)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    if (bank_owned !== '0 || bank_open !== '0 || bank_readable !== '0 || seg_count !== '0) begin
      gls_fail("a bank is not free after reset");
    end
    gls_finish("pra_asort");
  end

endmodule
