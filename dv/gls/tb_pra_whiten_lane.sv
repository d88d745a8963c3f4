// Gate-level test of one whitening MAC lane netlist.
`timescale 1ns / 10ps
module tb_pra_whiten_lane;

  localparam int unsigned AW = 18;
  localparam int unsigned XW = 32;
  localparam int unsigned YW = 16;
  localparam int unsigned PW = XW + YW;
  localparam int unsigned ExpW = 6;
  localparam int unsigned FlushCycles = 8;
  localparam int unsigned RandomCycles = 400;

  `include "gls_bench.svh"

  // DUT
  // The lane has no reset. With every load and the first step asserted for a
  // few cycles, its outputs must be known from then on while the inputs are.
  logic opnd_load;
  logic opnd_form;
  logic opnd_keep;
  logic [2*XW-1:0] m;
  logic [2*AW-1:0] a;
  logic [2*YW-1:0] h;
  logic [2*YW-1:0] y;
  logic prod_load;
  logic [PW-1:0] prod_rr;
  logic [PW-1:0] prod_ii;
  logic [PW-1:0] prod_ri;
  logic [PW-1:0] prod_ir;
  logic acc_step;
  logic acc_first;
  logic [ExpW-1:0] acc_exp;
  logic round_load;
  logic [2*AW-1:0] a_out;

  pra_whiten_lane dut (
      .clk_i       (clk_i),
      .opnd_load_i (opnd_load),
      .opnd_form_i (opnd_form),
      .opnd_keep_i (opnd_keep),
      .m_i         (m),
      .a_i         (a),
      .h_i         (h),
      .y_i         (y),
      .prod_load_i (prod_load),
      .prod_rr_o   (prod_rr),
      .prod_ii_o   (prod_ii),
      .prod_ri_o   (prod_ri),
      .prod_ir_o   (prod_ir),
      .acc_step_i  (acc_step),
      .acc_first_i (acc_first),
      .acc_exp_i   (acc_exp),
      .round_load_i(round_load),
      .a_o         (a_out)
  );

  task automatic drive_idle();
    {opnd_load, opnd_form, opnd_keep, prod_load, acc_step, acc_first, round_load} = '0;
    {m, a, h, y, acc_exp} = '0;
  endtask

  task automatic drive_random(bit flush);
    {m, a, h, y} = {$random, $random, $random, $random, $random, $random};
    acc_exp = $random;
    {opnd_form, opnd_keep} = $random;
    {opnd_load, prod_load, acc_step, round_load} = flush ? 4'hf : 4'($random);
    acc_first = flush ? 1'b1 : 1'($random);
  endtask

  // OUTPUTS
  bit flushed = 1'b0;

  always @(negedge clk_i) begin
    if (flushed) begin
      `GLS_KNOWN(prod_rr)
      `GLS_KNOWN(prod_ii)
      `GLS_KNOWN(prod_ri)
      `GLS_KNOWN(prod_ir)
      `GLS_KNOWN(a_out)
    end
  end

  initial begin
    gls_reset();
    gls_idle(IdleCycles);
    for (int n = 0; n < FlushCycles + RandomCycles; n++) begin
      drive_random(n < FlushCycles);
      @(posedge clk_i);
      #1 flushed = (n >= FlushCycles);
    end
    gls_finish("pra_whiten_lane");
  end

endmodule
