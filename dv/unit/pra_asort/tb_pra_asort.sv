// Sorter under test with its struct ports flattened for the C++ testbench.
module tb_pra_asort (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         cfg_valid_i,
    output logic         cfg_ready_o,
    input  logic         cfg_vid_i,
    input  logic         cfg_nearest_i,
    input  logic [ 23:0] cfg_radius_i,
    input  logic [ 23:0] cfg_step_i,
    input  logic [  4:0] cfg_segments_i,
    input  logic         child_valid_i,
    output logic         child_ready_o,
    input  logic         child_vid_i,
    input  logic         child_eoa_i,
    input  logic [ 23:0] child_metric_i,
    input  logic [ 63:0] child_sym_i,
    input  logic         close_valid_i,
    input  logic         close_vid_i,
    output logic [  1:0] bank_open_o,
    output logic [  1:0] bank_readable_o,
    output logic [  9:0] bank_segments_o,
    output logic [223:0] seg_count_o,
    input  logic [  1:0] rd_req_i,
    input  logic [  1:0] rd_bank_i,
    input  logic [  7:0] rd_seg_i,
    input  logic [ 11:0] rd_index_i,
    output logic [ 23:0] rd_metric0_o,
    output logic [ 63:0] rd_sym0_o,
    output logic [ 23:0] rd_metric1_o,
    output logic [ 63:0] rd_sym1_o,
    input  logic [  1:0] release_valid_i,
    input  logic [  1:0] release_bank_i,
    output logic         drop_o,
    output logic         nearest_valid_o,
    output logic         nearest_vid_o,
    output logic [ 23:0] nearest_radius_o,
    output logic [ 23:0] nearest_step_o
);

  pra_pkg::pra_sort_cfg_t cfg;
  pra_pkg::pra_child_t child;
  pra_pkg::pra_path_t [1:0] rd_data;

  // PACKING
  always_comb begin
    cfg = '0;
    cfg.vid = cfg_vid_i;
    cfg.nearest = cfg_nearest_i;
    cfg.radius = cfg_radius_i;
    cfg.seg_step = cfg_step_i;
    cfg.segments = cfg_segments_i;
    child = '0;
    child.vid = child_vid_i;
    child.eoa = child_eoa_i;
    child.path.metric = child_metric_i;
    child.path.sym = child_sym_i;
  end

  assign rd_metric0_o = rd_data[0].metric;
  assign rd_sym0_o = rd_data[0].sym;
  assign rd_metric1_o = rd_data[1].metric;
  assign rd_sym1_o = rd_data[1].sym;

  pra_asort u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_ready_o(cfg_ready_o),
      .cfg_i(cfg),
      .child_valid_i(child_valid_i),
      .child_ready_o(child_ready_o),
      .child_i(child),
      .close_valid_i(close_valid_i),
      .close_vid_i(close_vid_i),
      .bank_open_o(bank_open_o),
      .bank_readable_o(bank_readable_o),
      .bank_segments_o(bank_segments_o),
      .seg_count_o(seg_count_o),
      .rd_req_i(rd_req_i),
      .rd_bank_i(rd_bank_i),
      .rd_seg_i(rd_seg_i),
      .rd_index_i(rd_index_i),
      .rd_data_o(rd_data),
      .release_valid_i(release_valid_i),
      .release_bank_i(release_bank_i),
      .drop_o(drop_o),
      .nearest_valid_o(nearest_valid_o),
      .nearest_vid_o(nearest_vid_o),
      .nearest_radius_o(nearest_radius_o),
      .nearest_step_o(nearest_step_o)
  );

endmodule
