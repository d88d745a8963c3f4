// Pivot diagonals, weighted keys and V-BLAST pivot choice of the factorization.
module pra_chol_keys #(
    parameter int unsigned Layers = 8,
    localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned XW = 48
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   init_i,
    input  logic                                   step_i,
    input  logic signed       [Layers-1:0][XW-1:0] diag_i,
    input  logic signed       [Layers-1:0][XW-1:0] u_re_i,
    input  logic signed       [Layers-1:0][XW-1:0] u_im_i,
    input  pra_pkg::pra_qam_e [Layers-1:0]         qam_i,
    input  logic              [Layers-1:0]         active_i,
    input  logic                                   downlink_i,
    input  logic              [  IdxW-1:0]         depth_i,
    output logic                                   ready_o,
    output logic signed       [Layers-1:0][XW-1:0] pivot_o,
    output logic              [  IdxW-1:0]         best_o
);

  import pra_pkg::*;

  localparam int unsigned ProdW = 2 * XW;
  localparam int unsigned KeyW = XW + 9;
  localparam logic signed [ProdW+1:0] WideMax = {{(ProdW - XW + 3) {1'b0}}, {(XW - 1) {1'b1}}};
  localparam logic signed [ProdW+1:0] WideMin = {{(ProdW - XW + 3) {1'b1}}, {(XW - 1) {1'b0}}};

  function automatic logic [7:0] inverse_c2(pra_qam_e qam);
    unique case (qam)
      QamQpsk: return 8'd2;
      Qam16:   return 8'd10;
      Qam64:   return 8'd42;
      default: return 8'd170;
    endcase
  endfunction

  // DIAGONAL LANES
  // The new diagonal is formed with the rounding of the row update, one
  // cycle after u is written and before any row of the step lands.
  logic step_a_q;
  logic signed [XW-1:0] diag_q[Layers];
  logic signed [ProdW-1:0] square_re_q[Layers];
  logic signed [ProdW-1:0] square_im_q[Layers];
  logic signed [KeyW-1:0] key_q[Layers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_a_q <= 1'b0;
      ready_o  <= 1'b0;
    end else begin
      step_a_q <= step_i;
      ready_o  <= step_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < Layers; row++) begin
      diag_q[row] <= diag_i[row];
      square_re_q[row] <= $signed(u_re_i[row]) * $signed(u_re_i[row]);
      square_im_q[row] <= $signed(u_im_i[row]) * $signed(u_im_i[row]);
    end
  end

  function automatic logic signed [XW-1:0] next_diag(logic signed [XW-1:0] value,
                                                     logic signed [ProdW-1:0] square_re,
                                                     logic signed [ProdW-1:0] square_im);
    logic signed [ProdW+1:0] sum;
    logic signed [ProdW+1:0] diff;
    sum  = (ProdW + 2)'(square_re) + (ProdW + 2)'(square_im);
    diff = (ProdW + 2)'(value) - ((sum + ((ProdW + 2)'(1) <<< 29)) >>> 30);
    if (diff > WideMax) return WideMax[XW-1:0];
    if (diff < WideMin) return WideMin[XW-1:0];
    return diff[XW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < Layers; row++) begin
      logic signed [XW-1:0] diag;
      diag = init_i ? diag_i[row] : next_diag(diag_q[row], square_re_q[row], square_im_q[row]);
      if (init_i || ready_o) begin
        pivot_o[row] <= diag;
        key_q[row]   <= diag * $signed({1'b0, inverse_c2(qam_i[row])});
      end
    end
  end

  // SELECTION
  // Smallest key among the active layers, ties to the lower layer
  always_comb begin
    best_o = '0;
    for (int row = Layers - 1; row >= 0; row--) begin
      if (active_i[row] && (!active_i[best_o] || (key_q[row] <= key_q[best_o]))) begin
        best_o = IdxW'(row);
      end
    end
    if (downlink_i) begin
      best_o = depth_i;
    end
  end

endmodule
