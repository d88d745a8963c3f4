// Outstanding read and write bursts of the DMA master.
module pra_dma_count #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullLookasideCfg,
    localparam int unsigned OutW = pra_dma_pkg::DmaOutW
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            ar_fire_i,
    input  logic            r_end_i,    // last beat of a burst taken
    input  logic            aw_fire_i,
    input  logic            b_fire_i,
    output logic [OutW-1:0] rd_out_o,
    output logic [OutW-1:0] wr_out_o
);

  import pra_dma_pkg::*;

  localparam int unsigned MaxReads = Cfg.axi_max_bursts + MaxDescReads;
  localparam int unsigned MaxWrites = 32;

  if (MaxReads >= (1 << OutW)) begin : gen_width_check
    $error("pra_dma_count: outstanding reads exceed the register field");
  end

  logic [OutW-1:0] rd_out_q;
  logic [OutW-1:0] wr_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_q <= '0;
      wr_out_q <= '0;
    end else begin
      rd_out_q <= rd_out_q + OutW'(ar_fire_i) - OutW'(r_end_i);
      wr_out_q <= wr_out_q + OutW'(aw_fire_i) - OutW'(b_fire_i);
    end
  end

  assign rd_out_o = rd_out_q;
  assign wr_out_o = wr_out_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  reads_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(rd_out_q) <= MaxReads)
  else $error("pra_dma_count: %0d reads outstanding", rd_out_q);

  writes_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(wr_out_q) <= MaxWrites)
  else $error("pra_dma_count: %0d writes outstanding", wr_out_q);

  r_end_expected_a :
  assert property (@(posedge clk_i) disable iff (sva_off) r_end_i |-> (rd_out_q != '0) || ar_fire_i)
  else $error("pra_dma_count: read burst ended with none outstanding");

  b_expected_a :
  assert property (@(posedge clk_i) disable iff (sva_off) b_fire_i |-> (wr_out_q != '0) || aw_fire_i)
  else $error("pra_dma_count: write response with none outstanding");
`endif

endmodule
