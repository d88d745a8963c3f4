// Path extension unit with its struct ports flattened for the C++ testbench.
module tb_pra_extend (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         vec_valid_i,
    output logic         vec_ready_o,
    input  logic         vec_vid_i,
    input  logic         vec_root_i,
    input  logic         vec_nearest_i,
    input  logic [  2:0] vec_depth_i,
    input  logic [  1:0] vec_qam_i,
    input  logic [ 23:0] vec_zt_re_i,
    input  logic [ 23:0] vec_zt_im_i,
    input  logic [191:0] vec_row_re_i,
    input  logic [191:0] vec_row_im_i,
    input  logic [ 23:0] vec_radius_i,
    input  logic         surv_valid_i,
    output logic         surv_ready_o,
    input  logic         surv_vid_i,
    input  logic         surv_last_i,
    input  logic [ 23:0] surv_metric_i,
    input  logic [ 63:0] surv_sym_i,
    output logic [  7:0] child_valid_o,
    input  logic [  7:0] child_ready_i,
    output logic [  7:0] child_vid_o,
    output logic [  7:0] child_eoa_o,
    output logic [191:0] child_metric_o,
    output logic [511:0] child_sym_o,
    output logic         report_valid_o,
    output logic         report_vid_o,
    output logic [ 15:0] report_children_o,
    output logic [ 15:0] report_examined_o
);

  pra_pkg::pra_stage_vec_t vec;
  pra_pkg::pra_surv_t surv;
  pra_pkg::pra_child_t [7:0] child;

  // PACKING
  always_comb begin
    vec = '0;
    vec.vid = vec_vid_i;
    vec.root = vec_root_i;
    vec.nearest = vec_nearest_i;
    vec.depth = vec_depth_i;
    vec.qam = pra_pkg::pra_qam_e'(vec_qam_i);
    vec.zt.re = vec_zt_re_i;
    vec.zt.im = vec_zt_im_i;
    for (int j = 0; j < 8; j++) begin
      vec.row[j].re = vec_row_re_i[24*j+:24];
      vec.row[j].im = vec_row_im_i[24*j+:24];
    end
    vec.radius = vec_radius_i;
    surv = '0;
    surv.vid = surv_vid_i;
    surv.last = surv_last_i;
    surv.path.metric = surv_metric_i;
    surv.path.sym = surv_sym_i;
  end

  always_comb begin
    for (int block = 0; block < 8; block++) begin
      child_vid_o[block] = child[block].vid;
      child_eoa_o[block] = child[block].eoa;
      child_metric_o[24*block+:24] = child[block].path.metric;
      child_sym_o[64*block+:64] = child[block].path.sym;
    end
  end

  pra_extend u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .vec_valid_i(vec_valid_i),
      .vec_i(vec),
      .vec_ready_o(vec_ready_o),
      .surv_valid_i(surv_valid_i),
      .surv_i(surv),
      .surv_ready_o(surv_ready_o),
      .child_valid_o(child_valid_o),
      .child_o(child),
      .child_ready_i(child_ready_i),
      .report_valid_o(report_valid_o),
      .report_vid_o(report_vid_o),
      .report_children_o(report_children_o),
      .report_examined_o(report_examined_o)
  );

endmodule
