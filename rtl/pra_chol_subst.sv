// Substitution for L' = M^-1 and the scaled factor L, one depth row at a time.
module pra_chol_subst #(
    parameter int unsigned Layers = 8,
    localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned XW = 48,
    localparam int unsigned YW = 32,
    localparam int unsigned ShiftW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    // TERMS
    input logic row_start_i,
    input logic [IdxW-1:0] row_i,
    input logic [IdxW-1:0] row_layer_i,
    input logic signed [Layers-1:0][Layers-1:0][1:0][XW-1:0] mlay_i,  // [layer][depth][im, re]
    output logic signed [Layers-1:0][1:0][XW-1:0] v_o,  // rnd(acc, 30), saturated

    // ROWS OF L'
    input logic                                  diag_valid_i,
    input logic        [  IdxW-1:0]              diag_row_i,
    input logic        [    YW-1:0]              y_i,
    input logic        [ShiftW-1:0]              shift_i,
    input logic                                  lp_write_i,
    input logic        [  IdxW-1:0]              lp_row_i,
    input logic        [Layers-1:0]              lp_mask_i,
    input logic signed [Layers-1:0][1:0][XW-1:0] lp_value_i,

    // SCALED FACTOR
    input  logic                                          conv_valid_i,
    input  logic                 [  IdxW-1:0]             conv_row_i,
    input  logic                 [Layers-1:0][  IdxW-1:0] perm_i,
    input  pra_pkg::pra_qam_e    [Layers-1:0]             qam_i,         // by layer
    output pra_pkg::pra_cplx_l_t [Layers-1:0][Layers-1:0] l_o            // [depth][depth]
);

  import pra_pkg::*;

  localparam int unsigned LpW = 33;  // s2.30
  localparam int unsigned TermLanes = (Layers > 1) ? Layers - 1 : 1;
  localparam int unsigned DiagW = YW + 32;
  localparam int unsigned ConstW = 25;
  localparam int unsigned ConvW = LpW + ConstW + 1;

  localparam logic signed [ConvW-1:0] LMax = {{(ConvW - LW + 1) {1'b0}}, {(LW - 1) {1'b1}}};
  localparam logic signed [ConvW-1:0] LMin = {{(ConvW - LW + 1) {1'b1}}, {(LW - 1) {1'b0}}};
  localparam logic [DiagW-1:0] LpMax = {{(DiagW - LpW + 1) {1'b0}}, {(LpW - 1) {1'b1}}};

  // round(2^24 c) for QPSK to 256-QAM
  function automatic logic [ConstW-1:0] scale_const(pra_qam_e qam);
    unique case (qam)
      QamQpsk: return 25'd11863283;
      Qam16:   return 25'd5305422;
      Qam64:   return 25'd2588781;
      default: return 25'd1286754;
    endcase
  endfunction

  function automatic logic signed [16:0] chunk_l(logic signed [LpW-1:0] value, int unsigned index);
    if (index == 1) return value[32:16];
    return $signed({1'b0, value[15:0]});
  endfunction

  // L' ROWS
  logic signed [LpW-1:0] lp_q[Layers][Layers][2];  // [row][col][re, im]
  logic diag_valid_q;
  logic [IdxW-1:0] diag_row_q;
  logic [ShiftW-1:0] diag_shift_q;
  logic [DiagW-1:0] diag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_valid_q <= 1'b0;
    end else begin
      diag_valid_q <= diag_valid_i;
    end
  end

  // L'(i, i) = rnd(2^30 y, 16 + a), saturated
  always_ff @(posedge clk_i) begin
    diag_q <= {2'b00, y_i, 30'd0} + (DiagW'(1) << (15 + shift_i));
    diag_row_q <= diag_row_i;
    diag_shift_q <= shift_i;
  end

  always_ff @(posedge clk_i) begin
    if (lp_write_i) begin
      for (int unsigned col = 0; col < Layers; col++) begin
        if (lp_mask_i[col]) begin
          lp_q[lp_row_i][col][0] <= lp_value_i[col][0][LpW-1:0];
          lp_q[lp_row_i][col][1] <= lp_value_i[col][1][LpW-1:0];
        end
      end
    end
    if (diag_valid_q) begin
      logic [DiagW-1:0] value;
      value = diag_q >> (16 + diag_shift_q);
      lp_q[diag_row_q][diag_row_q][0] <= (value > LpMax) ? LpMax[LpW-1:0] : value[LpW-1:0];
      lp_q[diag_row_q][diag_row_q][1] <= '0;
    end
  end

  // TERM ISSUE
  // Lane j adds M(i, k) L'(k, j) for k = term, where j <= k. Term 0 goes out
  // in the cycle of the row start.
  logic issue_q;
  logic [IdxW-1:0] term_q;
  logic [IdxW-1:0] last_term_q;
  logic [IdxW-1:0] layer_q;
  logic issue;
  logic [IdxW-1:0] term;
  logic [IdxW-1:0] last_term;
  logic [IdxW-1:0] layer;

  always_comb begin
    issue = issue_q || (row_start_i && (row_i != '0));
    term = row_start_i ? '0 : term_q;
    last_term = row_start_i ? (row_i - 1'b1) : last_term_q;
    layer = row_start_i ? row_layer_i : layer_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
    end else if (start_i) begin
      issue_q <= 1'b0;
    end else begin
      issue_q <= issue && (term != last_term);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      term_q <= term + 1'b1;
      last_term_q <= last_term;
      layer_q <= layer;
    end
  end

  // TERM PIPELINE
  // Lane j only ever serves a row below j, so the last lane has no terms.
  logic [3:0] valid_q;
  logic [2:0] first_q;
  logic [3:0] last_q;
  logic signed [1:0][XW-1:0] m_q;
  logic signed [XW:0] m_sum_q;
  logic signed [1:0][LpW-1:0] l_q[TermLanes];
  logic signed [LpW:0] l_sum_q[TermLanes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], issue && !start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    first_q <= {first_q[1:0], term == '0};
    last_q <= {last_q[2:0], term == last_term};

    m_q <= mlay_i[layer][term];
    m_sum_q <= (XW + 1)'($signed(
        mlay_i[layer][term][0]
    )) + (XW + 1)'($signed(
        mlay_i[layer][term][1]
    ));
    for (int unsigned lane = 0; lane < TermLanes; lane++) begin
      if (lane <= int'(term)) begin
        l_q[lane] <= {lp_q[term][lane][1], lp_q[term][lane][0]};
        l_sum_q[lane] <= (LpW + 1)'(lp_q[term][lane][0]) + (LpW + 1)'(lp_q[term][lane][1]);
      end else begin
        l_q[lane] <= '0;
        l_sum_q[lane] <= '0;
      end
    end
  end

  logic signed [1:0][XW-1:0] v_lane[TermLanes];

  for (genvar lane = 0; lane < TermLanes; lane++) begin : gen_lane
    pra_chol_subst_lane u_lane (
        .clk_i      (clk_i),
        .m_i        (m_q),
        .m_sum_i    (m_sum_q),
        .l_i        (l_q[lane]),
        .l_sum_i    (l_sum_q[lane]),
        .acc_valid_i(valid_q[2]),
        .acc_first_i(first_q[2]),
        .done_i     (valid_q[3] && last_q[3]),
        .v_o        (v_lane[lane])
    );
  end

  always_comb begin
    v_o = '0;
    for (int unsigned lane = 0; lane < TermLanes; lane++) begin
      v_o[lane] = v_lane[lane];
    end
  end

  // SCALED FACTOR
  // l = rnd(L' c24, 32), saturated to s1.22
  logic [1:0] conv_valid_q;
  logic [IdxW-1:0] conv_row_q[2];
  logic signed [1:0][1:0][33:0] conv_part_q[Layers][2];  // [lane][part][l' chunk][c chunk]
  logic signed [ConvW-1:0] conv_q[Layers][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_valid_q <= '0;
    end else begin
      conv_valid_q <= {conv_valid_q[0], conv_valid_i && !start_i};
    end
  end

  always_ff @(posedge clk_i) begin
    conv_row_q[0] <= conv_row_i;
    conv_row_q[1] <= conv_row_q[0];
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      logic [ConstW-1:0] scale;
      scale = scale_const(qam_i[perm_i[lane]]);
      for (int unsigned part = 0; part < 2; part++) begin
        for (int unsigned lc = 0; lc < 2; lc++) begin
          conv_part_q[lane][part][lc][0] <= chunk_l(
              lp_q[conv_row_i][lane][part], lc
          ) * $signed(
              {1'b0, scale[15:0]}
          );
          conv_part_q[lane][part][lc][1] <= chunk_l(
              lp_q[conv_row_i][lane][part], lc
          ) * $signed(
              {8'd0, scale[24:16]}
          );
        end
      end
    end
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      for (int unsigned part = 0; part < 2; part++) begin
        conv_q[lane][part] <= ((ConvW'($signed(conv_part_q[lane][part][1][1])) <<< 32) |
                               ConvW'(conv_part_q[lane][part][0][0][31:0])) +
            (ConvW'($signed(conv_part_q[lane][part][0][1])) <<< 16) +
            (ConvW'($signed(conv_part_q[lane][part][1][0])) <<< 16) + (ConvW'(1) <<< 31);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      l_o <= '0;
    end else if (conv_valid_q[1]) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        if (lane <= int'(conv_row_q[1])) begin
          for (int unsigned part = 0; part < 2; part++) begin
            logic signed [ConvW-1:0] value;
            value = conv_q[lane][part] >>> 32;
            if (value > LMax) begin
              value = LMax;
            end else if (value < LMin) begin
              value = LMin;
            end
            if (part == 0) begin
              l_o[conv_row_q[1]][lane].re <= value[LW-1:0];
            end else begin
              l_o[conv_row_q[1]][lane].im <= value[LW-1:0];
            end
          end
        end
      end
    end
  end

endmodule
