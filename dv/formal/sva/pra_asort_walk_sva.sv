// Checker of the sorter walker for lane conflicts and the read count of a walk.
module pra_asort_walk_sva #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter int unsigned Lanes = 1,
    localparam int unsigned Sorters = Cfg.ps_blocks,
    localparam int unsigned SorterIdxW = (Sorters > 1) ? $clog2(Sorters) : 1
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   start_i,
    input logic [pra_pkg::KW-1:0]                 k_i,
    input logic                                   active_i,
    input logic [      Lanes-1:0][SorterIdxW-1:0] lane_sorter_i,
    input logic [      Lanes-1:0]                 lane_valid_i
);

  logic sva_off;

  assign sva_off = !rst_ni;

  // READS OF THE WALK
  int unsigned k_q;
  int unsigned reads_q;
  int unsigned reads_now;
  logic lanes_apart;

  always_comb begin
    reads_now   = 0;
    lanes_apart = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_valid_i[lane]) begin
        reads_now += 1;
        for (int other = 0; other < lane; other++) begin
          if (lane_valid_i[other] && (lane_sorter_i[other] == lane_sorter_i[lane])) begin
            lanes_apart = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      k_q <= 0;
      reads_q <= 0;
    end else if (start_i) begin
      k_q <= 32'(k_i);
      reads_q <= 0;
    end else begin
      reads_q <= reads_q + reads_now;
    end
  end

  // ASSERTIONS
  lanes_apart_a :
  assert property (@(posedge clk_i) disable iff (sva_off) lane_valid_i != '0 |-> lanes_apart)
  else $error("pra_asort_walk: two lanes read one path");

  reads_within_k_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      lane_valid_i != '0 |-> reads_q + reads_now <= k_q)
  else $error("pra_asort_walk: %0d reads with K of %0d", reads_q + reads_now, k_q);

  read_only_active_a :
  assert property (@(posedge clk_i) disable iff (sva_off) lane_valid_i != '0 |-> active_i)
  else $error("pra_asort_walk: read while idle");

  all_lanes_c :
  cover property (@(posedge clk_i) disable iff (sva_off) lane_valid_i == '1);

endmodule
