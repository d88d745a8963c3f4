// Forms the normalized precoding weights of one group from its factor and channel.
module pra_precode_form #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    localparam int unsigned Lanes = pra_pkg::ant_lanes(Cfg),
    localparam int unsigned Blocks = pra_pkg::ant_blocks(Cfg),
    localparam int unsigned Layers = Cfg.max_layers
) (
    input logic clk_i,
    input logic rst_ni,

    // Group start
    input  logic                                                                  start_valid_i,
    output logic                                                                  start_ready_o,
    input  pra_pkg::pra_cplx_m_t [pra_pkg::MaxLayers-1:0][pra_pkg::MaxLayers-1:0] m_i,
    input  logic signed          [     pra_pkg::ExpW-1:0]                         exp_i,
    input  logic                 [   pra_pkg::LayerW-1:0]                         n_layers_i,
    input  logic                 [pra_pkg::AntBlockW-1:0]                         last_block_i,
    input  logic                                                                  bank_i,

    // Channel store read, data one cycle later
    output logic                                          h_read_o,
    output logic                 [pra_pkg::LayerIdxW-1:0] h_col_o,
    output logic                 [pra_pkg::AntBlockW-1:0] h_block_o,
    input  pra_pkg::pra_cplx16_t [             Lanes-1:0] h_data_i,

    // Weight write
    output logic                                          w_write_o,
    output logic                                          w_bank_o,
    output logic                 [pra_pkg::LayerIdxW-1:0] w_col_o,
    output logic                 [pra_pkg::AntBlockW-1:0] w_block_o,
    output pra_pkg::pra_cplx_w_t [             Lanes-1:0] w_data_o,

    output logic done_o
);

  import pra_pkg::*;

  localparam int unsigned AW = PrecodeW;  // operand, H or conj(B)
  localparam int unsigned HiW = MW / 2;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned SquareW = 2 * AW - 1;
  localparam int unsigned Norm2W = 45;
  localparam int unsigned XW = 48;
  localparam int unsigned YW = 32;
  localparam int unsigned ScaleW = 66;
  localparam int unsigned BDepth = MaxLayers * Blocks;
  localparam int unsigned BAddrW = $clog2(BDepth);
  localparam int unsigned Groups = Lanes / 8;  // norm tree groups of eight lanes
  localparam int unsigned LaneSteps = 6;  // issue to rounded output
  localparam int unsigned TreeSteps = 5;  // squares to norm sum
  localparam int unsigned ScaleSteps = 5;  // issue to scaled entry
  localparam logic signed [ScaleW-1:0] MTop = ScaleW'(33'sh0_7fff_ffff);
  localparam logic [ShiftW-1:0] ShiftNorm = 5'd30;
  localparam logic [ShiftW-1:0] ShiftWeight = 5'd24;

  typedef enum logic [3:0] {
    StIdle,
    StPassB,
    StWaitB,
    StPassNorm,
    StWaitNorm,
    StRoot,
    StScale,
    StWaitScale,
    StPassW,
    StWaitW
  } state_e;

  typedef enum logic [1:0] {
    PassB    = 2'd0,
    PassNorm = 2'd1,
    PassW    = 2'd2
  } pass_e;

  typedef struct packed {
    pass_e                pass;
    logic                 first;
    logic                 last;
    logic [LayerIdxW-1:0] col;
    logic [AntBlockW-1:0] block;
  } lane_ctl_t;

  // GROUP REGISTERS
  state_e state_q;
  pra_cplx_m_t [MaxLayers-1:0][MaxLayers-1:0] m_q;
  pra_cplx_m_t [MaxLayers-1:0][MaxLayers-1:0] mp_q;  // M scaled by the norm
  logic [LayerIdxW-1:0] last_col_q;
  logic [AntBlockW-1:0] last_block_q;
  logic bank_q;
  logic [ShiftW-1:0] shift_b_q;

  assign start_ready_o = (state_q == StIdle);

  // ISSUE COUNTERS
  logic issue;
  logic issue_scale;
  logic [LayerIdxW-1:0] col_q;  // k
  logic [LayerIdxW-1:0] term_q;  // j
  logic [AntBlockW-1:0] block_q;
  logic term_end;
  logic block_end;
  logic col_end;
  logic pass_end;
  logic pass_b;
  logic [LayerIdxW-1:0] term_first;
  logic [LayerIdxW-1:0] next_col;

  assign issue = (state_q == StPassB) || (state_q == StPassNorm) || (state_q == StPassW);
  assign issue_scale = (state_q == StScale);
  assign pass_b = (state_q == StPassB);
  assign term_end = pass_b ? (term_q == last_col_q) : (term_q == col_q);
  assign block_end = issue_scale || (block_q == last_block_q);
  assign col_end = (col_q == last_col_q);
  assign pass_end = term_end && block_end && col_end;
  assign next_col = col_q + 1'b1;
  assign term_first = !pass_b ? '0 : block_end ? next_col : col_q;

  // LANE PIPELINE
  lane_ctl_t lane_ctl_q[1:LaneSteps];
  logic [LaneSteps:1] lane_valid_q;
  pra_cplx_m_t operand_m_q;
  pra_cplx_w_t [Lanes-1:0] b_data;
  pra_cplx_w_t [Lanes-1:0] out_q;

  // NORM TREE
  logic [TreeSteps-1:0] tree_valid_q;
  logic [Lanes-1:0][1:0][SquareW-1:0] square_q;  // [lane][im, re]
  logic [Lanes/2-1:0][SquareW+2:0] quad_q;
  logic [Groups-1:0][SquareW+4:0] group_q;
  logic [SquareW+6:0] total_q;
  logic [Norm2W-1:0] norm2_q;

  // ROOT AND SCALE
  logic [1:0] root_valid_q;
  logic [2:0][31:0] x_part_q;
  logic [XW-1:0] x_q;
  logic rsqrt_valid;
  logic [YW-1:0] rsqrt_y;
  logic [ShiftW-1:0] rsqrt_shift;
  logic [YW-1:0] y_q;
  logic [ShiftW-1:0] a_q;
  logic [ScaleSteps:1] scale_valid_q;
  logic [ScaleSteps:1][LayerIdxW-1:0] scale_col_q;
  logic [ScaleSteps:1][LayerIdxW-1:0] scale_term_q;

  function automatic logic [SquareW+6:0] group_sum(logic [Groups-1:0][SquareW+4:0] groups);
    logic [SquareW+6:0] sum;
    sum = '0;
    for (int unsigned g = 0; g < Groups; g++) begin
      sum = sum + (SquareW + 7)'(groups[g]);
    end
    return sum;
  endfunction

  logic out_take;
  logic pipe_empty;
  assign pipe_empty = !(|lane_valid_q) && !(|tree_valid_q) && !(|scale_valid_q);

  // SEQUENCER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      col_q   <= '0;
      term_q  <= '0;
      block_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (start_valid_i) begin
            state_q <= StPassB;
            col_q   <= '0;
            term_q  <= '0;
            block_q <= '0;
          end
        end
        StWaitB: begin
          if (pipe_empty) begin
            state_q <= StPassNorm;
          end
        end
        StWaitNorm: begin
          if (pipe_empty) begin
            state_q <= StRoot;
          end
        end
        StRoot: begin
          if (rsqrt_valid) begin
            state_q <= StScale;
          end
        end
        StWaitScale: begin
          if (pipe_empty) begin
            state_q <= StPassW;
          end
        end
        StWaitW: begin
          if (pipe_empty) begin
            state_q <= StIdle;
          end
        end
        default: begin
          // Pass and scale issue
          if (pass_end) begin
            col_q   <= '0;
            term_q  <= '0;
            block_q <= '0;
            unique case (state_q)
              StPassB: state_q <= StWaitB;
              StPassNorm: state_q <= StWaitNorm;
              StScale: state_q <= StWaitScale;
              default: state_q <= StWaitW;
            endcase
          end else if (!term_end) begin
            term_q <= term_q + 1'b1;
          end else begin
            term_q <= term_first;
            if (!block_end) begin
              block_q <= block_q + 1'b1;
            end else begin
              block_q <= '0;
              col_q   <= next_col;
            end
          end
        end
      endcase
    end
  end

  assign done_o = (state_q == StWaitW) && pipe_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (start_valid_i && start_ready_o) begin
      bank_q <= bank_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_valid_i && start_ready_o) begin
      m_q <= m_i;
      last_col_q <= LayerIdxW'(n_layers_i - 1'b1);
      last_block_q <= last_block_i;
      shift_b_q <= ShiftW'(7'sd22 - 7'(exp_i >>> 1));
    end
  end

  // OPERAND FETCH
  // Pass B reads H and M[j][k]. The norm and weight passes read conj(B) and
  // M[k][j] or its scaled copy.
  logic b_read;
  logic [BAddrW-1:0] b_read_addr;
  logic [BAddrW-1:0] b_write_addr;

  assign h_read_o  = issue && pass_b;
  assign h_col_o   = term_q;
  assign h_block_o = block_q;
  assign b_read    = issue && !pass_b;
  assign b_read_addr = BAddrW'(32'(term_q) * Blocks + 32'(block_q));

  typedef pra_cplx_w_t [Lanes-1:0] b_word_t;

  pra_ram_1r1w #(
      .Depth (BDepth),
      .data_t(b_word_t)
  ) u_b_store (
      .clk_i  (clk_i),
      .we_i   (out_take && (lane_ctl_q[LaneSteps].pass == PassB)),
      .waddr_i(b_write_addr),
      .wdata_i(out_q),
      .re_i   (b_read),
      .raddr_i(b_read_addr),
      .rdata_o(b_data)
  );

  assign b_write_addr = BAddrW'(32'(lane_ctl_q[LaneSteps].col) * Blocks
                                + 32'(lane_ctl_q[LaneSteps].block));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= {lane_valid_q[LaneSteps-1:1], issue};
    end
  end

  // Reset with the valids, because the last stage drives the weight write
  // address, which must be known from the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 1; s <= LaneSteps; s++) begin
        lane_ctl_q[s] <= '{pass: PassB, first: 1'b0, last: 1'b0, col: '0, block: '0};
      end
    end else begin
      lane_ctl_q[1].pass <= (state_q == StPassB) ? PassB :
          (state_q == StPassNorm) ? PassNorm : PassW;
      lane_ctl_q[1].first <= pass_b ? (term_q == col_q) : (term_q == '0);
      lane_ctl_q[1].last <= term_end;
      lane_ctl_q[1].col <= col_q;
      lane_ctl_q[1].block <= block_q;
      for (int unsigned s = 2; s <= LaneSteps; s++) begin
        lane_ctl_q[s] <= lane_ctl_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unique case (state_q)
      StPassB: operand_m_q <= m_q[term_q][col_q];
      StPassNorm: operand_m_q <= m_q[col_q][term_q];
      default: operand_m_q <= mp_q[col_q][term_q];
    endcase
  end

  // ROUNDING CONTROL
  logic [ShiftW-1:0] out_shift;
  logic out_symmetric;

  always_comb begin
    unique case (lane_ctl_q[4].pass)
      PassB: out_shift = shift_b_q;
      PassNorm: out_shift = ShiftNorm;
      default: out_shift = ShiftWeight;
    endcase
    out_symmetric = (lane_ctl_q[4].pass == PassB);
  end

  // PRODUCT LANES
  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    pra_precode_form_lane u_lane (
        .clk_i          (clk_i),
        .pass_b_i       (lane_ctl_q[1].pass == PassB),
        .h_i            (h_data_i[lane]),
        .b_i            (b_data[lane]),
        .m_i            (operand_m_q),
        .acc_valid_i    (lane_valid_q[4]),
        .acc_first_i    (lane_ctl_q[4].first),
        .out_shift_i    (out_shift),
        .out_symmetric_i(out_symmetric),
        .out_o          (out_q[lane]),
        .square_re_o    (square_q[lane][0]),
        .square_im_o    (square_q[lane][1])
    );
  end

  assign out_take  = lane_valid_q[LaneSteps] && lane_ctl_q[LaneSteps].last;
  assign w_write_o = out_take && (lane_ctl_q[LaneSteps].pass == PassW);
  assign w_bank_o  = bank_q;
  assign w_col_o   = lane_ctl_q[LaneSteps].col;
  assign w_block_o = lane_ctl_q[LaneSteps].block;
  assign w_data_o  = out_q;

  // NORM SUM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
    end else begin
      tree_valid_q <= {
        tree_valid_q[TreeSteps-2:0], out_take && (lane_ctl_q[LaneSteps].pass == PassNorm)
      };
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < Lanes / 2; q++) begin
      quad_q[q] <= (SquareW + 3)'(square_q[2*q][0]) + (SquareW + 3)'(square_q[2*q][1])
          + (SquareW + 3)'(square_q[2*q+1][0]) + (SquareW + 3)'(square_q[2*q+1][1]);
    end
    for (int unsigned g = 0; g < Groups; g++) begin
      group_q[g] <= (SquareW + 5)'(quad_q[4*g]) + (SquareW + 5)'(quad_q[4*g+1])
          + (SquareW + 5)'(quad_q[4*g+2]) + (SquareW + 5)'(quad_q[4*g+3]);
    end
    total_q <= group_sum(group_q);
    if (state_q == StWaitB) begin
      norm2_q <= '0;
    end else if (tree_valid_q[TreeSteps-2]) begin
      norm2_q <= norm2_q + Norm2W'(total_q);
    end
  end

  // RECIPROCAL SQUARE ROOT
  // The norm is divided by the layer count through the constant reciprocal
  // table. x is N2 / n at 30 fraction bits.
  logic [RecipW-1:0] recip;
  logic [63:0] x_sum;
  logic root_start;

  assign recip = seg_recip(SegW'(last_col_q) + 1'b1);
  assign root_start = (state_q == StWaitNorm) && pipe_empty;
  assign x_sum = 64'(x_part_q[0]) + (64'(x_part_q[1]) << 15) + (64'(x_part_q[2]) << 30) + 64'd8;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q <= '0;
    end else begin
      root_valid_q <= {root_valid_q[0], root_start};
    end
  end

  always_ff @(posedge clk_i) begin
    x_part_q[0] <= 32'(norm2_q[14:0]) * 32'(recip);
    x_part_q[1] <= 32'(norm2_q[29:15]) * 32'(recip);
    x_part_q[2] <= 32'(norm2_q[44:30]) * 32'(recip);
    if ((x_sum >> 4) == '0) begin
      x_q <= XW'(1);
    end else if ((x_sum >> 4) > ((64'd1 << XW) - 1)) begin
      x_q <= '1;
    end else begin
      x_q <= XW'(x_sum >> 4);
    end
  end

  pra_rsqrt #(
      .tag_t(logic)
  ) u_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(root_valid_q[1]),
      .x_i    (x_q),
      .tag_i  (1'b0),
      .valid_o(rsqrt_valid),
      .y_o    (rsqrt_y),
      .shift_o(rsqrt_shift),
      .tag_o  ()
  );

  always_ff @(posedge clk_i) begin
    if (rsqrt_valid) begin
      y_q <= rsqrt_y;
      a_q <= rsqrt_shift;
    end
  end

  // SCALED FACTOR
  // One entry of M a cycle, scaled as m' = rnd(m y, 16 + a) and saturated.
  pra_cplx_m_t scale_m_q;
  logic signed [1:0][3:0][2*HiW+1:0] scale_part_q;  // [im, re][hh, hl, lh, ll]
  logic signed [1:0][ScaleW-1:0] scale_sum_q;
  logic signed [1:0][ScaleW-1:0] scale_round_q;
  logic signed [HiW:0] y_hi;
  logic signed [HiW:0] y_lo;
  logic [ShiftW:0] scale_shift;

  assign y_hi = {1'b0, y_q[YW-1:HiW]};
  assign y_lo = {1'b0, y_q[HiW-1:0]};
  assign scale_shift = 6'd16 + (ShiftW + 1)'(a_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= '0;
    end else begin
      scale_valid_q <= {scale_valid_q[ScaleSteps-1:1], issue_scale};
    end
  end

  always_ff @(posedge clk_i) begin
    scale_m_q <= m_q[col_q][term_q];
    scale_col_q <= {scale_col_q[ScaleSteps-1:1], col_q};
    scale_term_q <= {scale_term_q[ScaleSteps-1:1], term_q};

    for (int unsigned part = 0; part < 2; part++) begin
      logic signed [MW-1:0] value;
      logic signed [ HiW:0] m_hi;
      logic signed [ HiW:0] m_lo;
      value = (part == 0) ? scale_m_q.re : scale_m_q.im;
      m_hi  = (HiW + 1)'($signed(value[MW-1:HiW]));
      m_lo  = {1'b0, value[HiW-1:0]};
      scale_part_q[part][0] <= (2 * HiW + 2)'(m_hi) * (2 * HiW + 2)'(y_hi);
      scale_part_q[part][1] <= (2 * HiW + 2)'(m_hi) * (2 * HiW + 2)'(y_lo);
      scale_part_q[part][2] <= (2 * HiW + 2)'(m_lo) * (2 * HiW + 2)'(y_hi);
      scale_part_q[part][3] <= (2 * HiW + 2)'(m_lo) * (2 * HiW + 2)'(y_lo);
      scale_sum_q[part] <= (ScaleW'($signed(
          scale_part_q[part][0]
      )) <<< (2 * HiW)) + (ScaleW'($signed(
          scale_part_q[part][1]
      )) <<< HiW) + (ScaleW'($signed(
          scale_part_q[part][2]
      )) <<< HiW) + ScaleW'($signed(
          scale_part_q[part][3]
      ));
      scale_round_q[part] <= $signed(scale_sum_q[part]) + (ScaleW'(1) << (scale_shift - 1'b1));
    end

    if (scale_valid_q[ScaleSteps-1]) begin
      for (int unsigned part = 0; part < 2; part++) begin
        logic signed [ScaleW-1:0] shifted;
        logic signed [MW-1:0] clamped;
        shifted = $signed(scale_round_q[part]) >>> scale_shift;
        if (shifted > MTop) begin
          clamped = MW'(MTop);
        end else if (shifted < -MTop - 1) begin
          clamped = MW'(-MTop - 1);
        end else begin
          clamped = MW'(shifted);
        end
        if (part == 0) begin
          mp_q[scale_col_q[ScaleSteps-1]][scale_term_q[ScaleSteps-1]].re <= clamped;
        end else begin
          mp_q[scale_col_q[ScaleSteps-1]][scale_term_q[ScaleSteps-1]].im <= clamped;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      start_valid_i && start_ready_o |-> (n_layers_i != '0) && (32'(n_layers_i) <= Layers))
  else $error("pra_precode_form: start with %0d layers", n_layers_i);

  // Every weight word of the group is written exactly once
  logic [LayerIdxW+AntBlockW:0] sva_weight_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_weight_words_q <= '0;
    end else if (start_valid_i && start_ready_o) begin
      sva_weight_words_q <= '0;
    end else if (w_write_o) begin
      sva_weight_words_q <= sva_weight_words_q + 1'b1;
    end
  end

  weight_words_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      done_o |-> 32'(sva_weight_words_q) == (32'(last_col_q) + 1) * (32'(last_block_q) + 1))
  else $error("pra_precode_form: %0d weight words written", sva_weight_words_q);

  b_written_in_pass_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      out_take && (lane_ctl_q[LaneSteps].pass == PassB) |-> (state_q == StPassB) ||
      (state_q == StWaitB))
  else $error("pra_precode_form: B written outside its pass");

  w_written_in_pass_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      w_write_o |-> (state_q == StPassW) || (state_q == StWaitW))
  else $error("pra_precode_form: W written outside its pass");

  root_once_a :
  assert property (@(posedge clk_i) disable iff (sva_off) rsqrt_valid |-> (state_q == StRoot))
  else $error("pra_precode_form: reciprocal square root outside its step");

  done_pulse_a :
  assert property (@(posedge clk_i) disable iff (sva_off) done_o |=> !done_o)
  else $error("pra_precode_form: done held");
`endif

endmodule
