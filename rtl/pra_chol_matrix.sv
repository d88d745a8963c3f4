// Working matrix of the factorization, both sweep copies, with their write ports.
module pra_chol_matrix #(
    parameter int unsigned Layers = 8,
    localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned XW = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // GROUP
    input logic                                                                     load_i,
    input pra_pkg::pra_cplx_gram_t [pra_pkg::MaxLayers-1:0][pra_pkg::MaxLayers-1:0] g_i,
    input logic                    [            Layers-1:0]                         layers_i,
    input logic                    [      pra_pkg::N0W-1:0]                         n0_i,
    input logic signed             [     pra_pkg::ExpW-1:0]                         exp_i,
    input logic                                                                     mmse_i,

    // WRITES
    input logic                                  square_valid_i,
    input logic                                  square_copy_i,
    input logic                                  square_transfer_i,
    input logic        [  IdxW-1:0]              square_pivot_i,
    input logic signed [    XW-1:0]              square_i,
    input logic                                  swept_valid_i,
    input logic                                  swept_copy_i,
    input logic                                  swept_transfer_i,
    input logic        [  IdxW-1:0]              swept_pivot_i,
    input logic signed [Layers-1:0][1:0][XW-1:0] swept_i,
    input logic                                  row_valid_i,
    input logic                                  row_copy_i,
    input logic                                  row_transfer_i,
    input logic                                  row_diag_i,
    input logic        [  IdxW-1:0]              row_index_i,
    input logic        [Layers-1:0]              row_mask_i,
    input logic signed [Layers-1:0][1:0][XW-1:0] row_i,

    output logic signed [1:0][Layers-1:0][Layers-1:0][1:0][XW-1:0] x_o  // [copy][row][col][im, re]
);

  import pra_chol_pkg::WideMax;
  import pra_chol_pkg::cplx_t;
  import pra_chol_pkg::sat_x;
  import pra_chol_pkg::conj;

  // Only the lower triangle is written.
  cplx_t x_q[2][Layers][Layers];  // [copy][row][col]

  always_comb begin
    for (int unsigned copy = 0; copy < 2; copy++) begin
      for (int unsigned row = 0; row < Layers; row++) begin
        for (int unsigned col = 0; col < Layers; col++) begin
          x_o[copy][row][col] = (col <= row) ? x_q[copy][row][col] : '0;
        end
      end
    end
  end

  // LOADING
  // The second copy has the loading removed so that a singular channel
  // floors a pivot whatever N0 is.
  logic load_q;
  logic loading_valid_q;
  logic signed [XW-1:0] loading_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
      loading_valid_q <= 1'b0;
    end else begin
      load_q <= load_i;
      loading_valid_q <= load_q;
    end
  end

  always_ff @(posedge clk_i) begin
    int shift;
    logic signed [63:0] loading;
    shift = 2 - int'(exp_i);
    if (shift > 0) begin
      loading = (64'(n0_i) + (64'sd1 <<< (shift - 1))) >>> shift;
    end else begin
      loading = 64'(n0_i) <<< (-shift);
    end
    loading_q <= (loading > 64'(WideMax)) ? WideMax[XW-1:0] : loading[XW-1:0];
    if (!mmse_i) begin
      loading_q <= '0;
    end
  end

  // WORKING MATRIX
  // The last sweep step of the first copy writes every entry once, and each
  // write is negated in the following cycle, which leaves W = -X. Every
  // entry decodes its own write enables, and later writes in the list win.
  logic [Layers-1:0][Layers-1:0] negate_pending_q;
  cplx_t [Layers-1:0] swept_conj;

  always_comb begin
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      swept_conj[lane] = conj(swept_i[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      negate_pending_q <= '0;
    end else begin
      for (int unsigned row = 0; row < Layers; row++) begin
        for (int unsigned col = 0; col < Layers; col++) begin
          negate_pending_q[row][col] <= (square_valid_i && square_transfer_i
              && (row == col) && (row == int'(square_pivot_i)))
              || (swept_valid_i && swept_transfer_i && (col == int'(swept_pivot_i))
              && layers_i[row] && (row > col))
              || (swept_valid_i && swept_transfer_i && (row == int'(swept_pivot_i))
              && (col < row))
              || (row_valid_i && row_transfer_i && row_mask_i[col] && (row_diag_i ? (row == col)
              : (row == int'(row_index_i))));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < Layers; row++) begin
      for (int unsigned col = 0; col <= row; col++) begin
        for (int unsigned copy = 0; copy < 2; copy++) begin
          if (load_i) begin
            x_q[copy][row][col][0] <= XW'(g_i[col][row].re);
            x_q[copy][row][col][1] <= -XW'(g_i[col][row].im);
          end else begin
            if ((copy == 1) && (row == col) && loading_valid_q && layers_i[row]) begin
              x_q[copy][row][col][0] <= x_q[copy][row][col][0] - loading_q;
            end
            if (square_valid_i && (int'(square_copy_i) == copy) && (row == col)
                && (row == int'(square_pivot_i))) begin
              x_q[copy][row][col] <= {{XW{1'b0}}, square_i};
            end
            if (swept_valid_i && (int'(swept_copy_i) == copy)) begin
              if ((col == int'(swept_pivot_i)) && (row > col) && layers_i[row]) begin
                x_q[copy][row][col] <= swept_i[row];
              end else if ((row == int'(swept_pivot_i)) && (col < row)) begin
                x_q[copy][row][col] <= swept_conj[col];
              end
            end
            if (row_valid_i && (int'(row_copy_i) == copy) && row_mask_i[col]
                && (row_diag_i ? (row == col) : (row == int'(row_index_i)))) begin
              x_q[copy][row][col] <= row_i[col];
            end
            if ((copy == 0) && negate_pending_q[row][col]) begin
              x_q[copy][row][col][0] <= sat_x(-(XW + 1)'($signed(x_q[copy][row][col][0])));
              x_q[copy][row][col][1] <= sat_x(-(XW + 1)'($signed(x_q[copy][row][col][1])));
            end
          end
        end
      end
    end
  end

endmodule
