// Substitution for L' = M^-1 and the scaled factor L, one depth row at a time.
module pra_chol_subst #(
    parameter int unsigned Layers = 8,
    localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned WideW = 48,
    localparam int unsigned YW = 32,
    localparam int unsigned ShiftW = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [pra_pkg::LayerW-1:0] n_layers_i,
    input logic [Layers-1:0] depth_valid_i,
    input logic [Layers-1:0][IdxW-1:0] perm_i,
    input logic [Layers-1:0][YW-1:0] y_i,
    input logic [Layers-1:0][ShiftW-1:0] shift_i,
    input pra_pkg::pra_qam_e [Layers-1:0] qam_i,  // by layer
    input logic signed [Layers-1:0][Layers-1:0][1:0][WideW-1:0] mlay_i,  // [layer][depth][im, re]
    output logic done_o,
    output pra_pkg::pra_cplx_l_t [Layers-1:0][Layers-1:0] l_o  // [depth][depth]
);

  import pra_pkg::*;

  localparam int unsigned LpW = 33;  // s2.30
  localparam int unsigned ProdW = WideW + LpW + 1;
  localparam int unsigned AccW = ProdW + 4;
  localparam int unsigned ScaleW = WideW + YW;
  localparam int unsigned ConstW = 25;
  localparam int unsigned ConvW = LpW + ConstW;

  typedef struct packed {
    logic signed [LpW-1:0] im;
    logic signed [LpW-1:0] re;
  } lp_t;

  localparam logic signed [ScaleW:0] LpMax = {{(ScaleW - LpW + 2) {1'b0}}, {(LpW - 1) {1'b1}}};
  localparam logic signed [ScaleW:0] LpMin = {{(ScaleW - LpW + 2) {1'b1}}, {(LpW - 1) {1'b0}}};
  localparam logic signed [AccW-1:0] WideMax = {{(AccW - WideW + 1) {1'b0}}, {(WideW - 1) {1'b1}}};
  localparam logic signed [AccW-1:0] WideMin = {{(AccW - WideW + 1) {1'b1}}, {(WideW - 1) {1'b0}}};
  localparam logic signed [ConvW-1:0] LMax = {{(ConvW - LW + 1) {1'b0}}, {(LW - 1) {1'b1}}};
  localparam logic signed [ConvW-1:0] LMin = {{(ConvW - LW + 1) {1'b1}}, {(LW - 1) {1'b0}}};

  function automatic logic signed [LpW-1:0] sat_lp(logic signed [ScaleW:0] value);
    if (value > LpMax) return LpMax[LpW-1:0];
    if (value < LpMin) return LpMin[LpW-1:0];
    return value[LpW-1:0];
  endfunction

  // rnd(acc, 30), saturated to 48 bits
  function automatic logic signed [WideW-1:0] sat_wide(logic signed [AccW-1:0] value);
    logic signed [AccW-1:0] rounded;
    rounded = (value + (AccW'(1) <<< 29)) >>> 30;
    if (rounded > WideMax) return WideMax[WideW-1:0];
    if (rounded < WideMin) return WideMin[WideW-1:0];
    return rounded[WideW-1:0];
  endfunction

  // rnd(value, 32), saturated to s1.22
  function automatic logic signed [LW-1:0] sat_l(logic signed [ConvW-1:0] value);
    logic signed [ConvW-1:0] rounded;
    rounded = (value + (ConvW'(1) <<< 31)) >>> 32;
    if (rounded > LMax) return LMax[LW-1:0];
    if (rounded < LMin) return LMin[LW-1:0];
    return rounded[LW-1:0];
  endfunction

  // round(2^24 c) for QPSK to 256-QAM
  function automatic logic [ConstW-1:0] scale_const(pra_qam_e qam);
    unique case (qam)
      QamQpsk: return 25'd11863283;
      Qam16:   return 25'd5305422;
      Qam64:   return 25'd2588781;
      default: return 25'd1286754;
    endcase
  endfunction

  // SEQUENCER
  typedef enum logic [2:0] {
    SubIdle,
    SubTerm,
    SubDrain,
    SubRound,
    SubWrite,
    SubConvert,
    SubDone
  } sub_state_e;

  sub_state_e state_q;
  logic [IdxW:0] row_q;
  logic [IdxW-1:0] term_q;
  logic [IdxW-1:0] row_idx;
  logic term_valid_q;
  logic row_ready;

  assign row_idx   = row_q[IdxW-1:0];
  assign row_ready = depth_valid_i[row_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SubDone;
      row_q <= '0;
      term_q <= '0;
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= (state_q == SubTerm);
      if (start_i) begin
        state_q <= SubIdle;
        row_q   <= '0;
      end else begin
        unique case (state_q)
          SubIdle: begin
            if (row_q == (IdxW + 1)'(n_layers_i)) begin
              state_q <= SubDone;
            end else if (row_ready) begin
              term_q  <= '0;
              state_q <= (row_q == '0) ? SubRound : SubTerm;
            end
          end
          SubTerm: begin
            if ((IdxW + 1)'(term_q) == row_q - 1'b1) begin
              state_q <= SubDrain;
            end
            term_q <= term_q + 1'b1;
          end
          SubDrain: state_q <= SubRound;
          SubRound: state_q <= SubWrite;
          SubWrite: state_q <= SubConvert;
          SubConvert: begin
            row_q   <= row_q + 1'b1;
            state_q <= SubIdle;
          end
          default:  state_q <= SubDone;
        endcase
      end
    end
  end

  assign done_o = (state_q == SubDone) && !start_i;

  // TERMS
  // Lane j adds M(i, k) L'(k, j) for k = term, where j <= k.
  lp_t lp_q[Layers][Layers];
  logic signed [ProdW-1:0] prod_re_q[Layers];
  logic signed [ProdW-1:0] prod_im_q[Layers];
  logic signed [AccW-1:0] acc_re_q[Layers];
  logic signed [AccW-1:0] acc_im_q[Layers];
  logic signed [WideW-1:0] m_re;
  logic signed [WideW-1:0] m_im;

  assign m_re = mlay_i[perm_i[row_idx]][term_q][0];
  assign m_im = mlay_i[perm_i[row_idx]][term_q][1];

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      if (lane <= int'(term_q)) begin
        prod_re_q[lane] <= m_re * lp_q[term_q][lane].re - m_im * lp_q[term_q][lane].im;
        prod_im_q[lane] <= m_re * lp_q[term_q][lane].im + m_im * lp_q[term_q][lane].re;
      end else begin
        prod_re_q[lane] <= '0;
        prod_im_q[lane] <= '0;
      end
    end
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      if (state_q == SubIdle) begin
        acc_re_q[lane] <= '0;
        acc_im_q[lane] <= '0;
      end else if (term_valid_q) begin
        acc_re_q[lane] <= acc_re_q[lane] + AccW'(prod_re_q[lane]);
        acc_im_q[lane] <= acc_im_q[lane] + AccW'(prod_im_q[lane]);
      end
    end
  end

  // SCALE BY THE PIVOT ROOT
  logic signed [ScaleW:0] scaled_re_q[Layers];
  logic signed [ScaleW:0] scaled_im_q[Layers];
  logic signed [ScaleW:0] diag_q;
  logic [YW-1:0] row_y;
  logic [ShiftW-1:0] row_shift;

  assign row_y = y_i[row_idx];
  assign row_shift = shift_i[row_idx];

  always_ff @(posedge clk_i) begin
    if (state_q == SubRound) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        scaled_re_q[lane] <= sat_wide(acc_re_q[lane]) * $signed({1'b0, row_y});
        scaled_im_q[lane] <= sat_wide(acc_im_q[lane]) * $signed({1'b0, row_y});
      end
      diag_q <= (ScaleW + 1)'($signed({1'b0, row_y, 30'd0}));
    end
  end

  function automatic logic signed [ScaleW:0] round_scale(logic signed [ScaleW:0] value,
                                                         logic [ShiftW-1:0] shift);
    return (value + ((ScaleW + 1)'(1) <<< (15 + shift))) >>> (16 + shift);
  endfunction

  always_ff @(posedge clk_i) begin
    if (state_q == SubWrite) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        if (lane < int'(row_q)) begin
          lp_q[row_idx][lane].re <= sat_lp(-round_scale(scaled_re_q[lane], row_shift));
          lp_q[row_idx][lane].im <= sat_lp(-round_scale(scaled_im_q[lane], row_shift));
        end else if (lane == int'(row_q)) begin
          lp_q[row_idx][lane].re <= sat_lp(round_scale(diag_q, row_shift));
          lp_q[row_idx][lane].im <= '0;
        end
      end
    end
  end

  // SCALED FACTOR
  logic signed [ConvW-1:0] conv_re_q[Layers];
  logic signed [ConvW-1:0] conv_im_q[Layers];
  logic [IdxW-1:0] conv_row_q;
  logic conv_valid_q;

  always_ff @(posedge clk_i) begin
    if (state_q == SubConvert) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        conv_re_q[lane] <= lp_q[row_idx][lane].re * $signed(
            {1'b0, scale_const(qam_i[perm_i[lane]])}
        );
        conv_im_q[lane] <= lp_q[row_idx][lane].im * $signed(
            {1'b0, scale_const(qam_i[perm_i[lane]])}
        );
      end
      conv_row_q <= row_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      conv_valid_q <= 1'b0;
    end else begin
      conv_valid_q <= (state_q == SubConvert) && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      l_o <= '0;
    end else if (conv_valid_q) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        if (lane <= int'(conv_row_q)) begin
          l_o[conv_row_q][lane].re <= sat_l(conv_re_q[lane]);
          l_o[conv_row_q][lane].im <= sat_l(conv_im_q[lane]);
        end
      end
    end
  end

endmodule
