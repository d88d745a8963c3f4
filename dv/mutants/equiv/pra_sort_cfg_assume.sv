// Sorter side of the stage sequencer, taken as an assumption in the M25 proof.
module pra_sort_cfg_assume #(
    parameter int unsigned Sorters = 8
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [Sorters-1:0] valid_i,
    input logic [Sorters-1:0] ready_i
);

  // The condition of sort_cfg_ready_a, which every engine and top-level run
  // checks. It is an immediate assumption so that it holds in the cycle the
  // proof compares, not only at the next clock edge.
  always_comb begin
    if (rst_ni) begin
      sort_cfg_ready_m : assume ((valid_i & ~ready_i) == '0);
    end
  end

endmodule

bind pra_stage_ctrl pra_sort_cfg_assume #(
    .Sorters(Sorters)
) u_sort_cfg_assume (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(sort_cfg_valid_o),
    .ready_i(sort_cfg_ready_i)
);
