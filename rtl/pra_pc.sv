// PC block that forms the survivor terms and deals survivors to the PS blocks.
module pra_pc
  import pra_pkg::*;
  import pra_extend_pkg::*;
#(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type vec_t = pra_pkg::pra_stage_vec_t,
    parameter type surv_t = pra_pkg::pra_surv_t,
    localparam int unsigned Blocks = Cfg.ps_blocks,
    localparam int unsigned Contexts = 1 << StageCtxW
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          vec_valid_i,
    input  vec_t                          vec_i,
    output logic                          vec_ready_o,
    input  logic                          surv_valid_i,
    input  surv_t                         surv_i,
    output logic                          surv_ready_o,
    output logic           [  Blocks-1:0] token_push_o,
    output pra_ext_token_t                token_o,
    input  logic           [  Blocks-1:0] token_room_i,
    output pra_ext_ctx_t   [Contexts-1:0] ctx_o
);

  localparam int unsigned SetupRounds = MaxRings / 4;
  localparam int unsigned RadicandW = 32;
  localparam int unsigned Stages = PcStages;
  localparam int unsigned CordicOut = 16;
  localparam logic [MetricW-1:0] MetricMax = '1;

  // Odd symbol coordinate times a factor entry, negated when minus is set
  // The coordinate 2 * index - 15 has magnitude m = 2k + 1, with k the low
  // index bits for a positive coordinate and their complement otherwise. A
  // negative product is formed as ~value * m + m, so that the terms of a
  // partial sum stay shifted rows of one carry-save tree with one adder.
  function automatic logic signed [PcWideW-1:0] odd_term(logic signed [LW-1:0] value,
                                                         logic [3:0] index, logic minus);
    logic [2:0] k;
    logic negate;
    logic signed [PcWideW-1:0] u;
    k = index[3] ? index[2:0] : ~index[2:0];
    negate = minus ^ !index[3];
    u = negate ? ~PcWideW'(value) : PcWideW'(value);
    return u + (k[0] ? u <<< 1 : '0) + (k[1] ? u <<< 2 : '0) + (k[2] ? u <<< 3 : '0) +
        (negate ? PcWideW'({k, 1'b1}) : '0);
  endfunction

  logic live_q;

  logic sva_off;

  assign sva_off = !rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // VECTOR TABLES
  logic [Contexts-1:0] table_root_q;
  logic [Contexts-1:0] table_nearest_q;
  logic [Contexts-1:0][LayerIdxW-1:0] table_depth_q;
  pra_qam_e [Contexts-1:0] table_qam_q;
  pra_cplx_z_t [Contexts-1:0] table_zt_q;
  pra_cplx_l_t [Contexts-1:0][MaxLayers-2:0] table_row_q;  // off-diagonal part
  logic [Contexts-1:0][MetricW-1:0] table_rad_q;
  logic [Contexts-1:0] table_ready_q;
  logic [Contexts-1:0] table_ready_d;
  logic [Contexts-1:0][LttW-1:0] table_l_q;
  logic [Contexts-1:0][L2W-1:0] table_l2_q;
  logic [Contexts-1:0][2:0][NearW-2:0] table_odd_q;  // 3 l, 5 l and 7 l
  logic [Contexts-1:0][MaxRings-1:0][MagW-1:0] table_radius_q;

  logic setup_busy_q;
  logic [StageCtxW-1:0] setup_vid_q;
  logic [$clog2(SetupRounds+1)-1:0] setup_round_q;
  logic setup_write_q;
  logic [$clog2(SetupRounds)-1:0] setup_write_round_q;
  logic [3:0][2*LttW-1:0] setup_product_q;
  logic [LttW-1:0] setup_factor;
  logic l2_write_q;
  logic vec_take;
  logic [NearW-2:0] setup_odd_l;
  logic [LttW-1:0] setup_l_q;  // l_tt of the vector in setup
  logic signed [LW-1:0] vec_diag;
  logic [LttW-1:0] vec_l;

  assign vec_ready_o = live_q && !setup_busy_q && !setup_write_q;
  assign vec_take = vec_valid_i && vec_ready_o;
  assign vec_diag = vec_i.row[vec_i.depth].re;
  assign vec_l = vec_diag < 0 ? '0 : LttW'(vec_diag);
  assign setup_odd_l = (NearW - 1)'(setup_l_q);

  // Flags after this edge, for the S0 ready bit
  always_comb begin
    table_ready_d = table_ready_q;
    if (vec_take) table_ready_d[vec_i.vid] = 1'b0;
    if (setup_write_q && !setup_busy_q) table_ready_d[setup_vid_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_ready_q <= '0;
      setup_busy_q  <= 1'b0;
      setup_vid_q   <= '0;
      setup_round_q <= '0;
      setup_write_q <= 1'b0;
      l2_write_q    <= 1'b0;
    end else begin
      setup_write_q <= setup_busy_q;
      l2_write_q    <= setup_write_q && !setup_busy_q;
      if (vec_take) begin
        table_ready_q[vec_i.vid] <= 1'b0;
        setup_busy_q <= 1'b1;
        setup_vid_q <= vec_i.vid;
        setup_round_q <= '0;
      end else if (setup_busy_q) begin
        setup_round_q <= setup_round_q + 1'b1;
        if (setup_round_q == ($bits(setup_round_q))'(SetupRounds - 1)) setup_busy_q <= 1'b0;
      end
      if (setup_write_q && !setup_busy_q) table_ready_q[setup_vid_q] <= 1'b1;
    end
  end

  // Ring radii four a round, then l_tt^2
  // The first multiplier forms l_tt^2 in the cycle after the last round, in
  // which it is free, and l2 is written one cycle after the ready flag. A
  // survivor of the vector reads l2 no earlier than 20 cycles later.
  assign setup_factor = setup_busy_q ? LttW'(pra_ring_table::ring_sqrt(
      table_qam_q[setup_vid_q], 5'(4 * setup_round_q)
  )) : setup_l_q;

  always_ff @(posedge clk_i) begin
    if (vec_take) begin
      table_root_q[vec_i.vid] <= vec_i.root;
      table_nearest_q[vec_i.vid] <= vec_i.nearest;
      table_depth_q[vec_i.vid] <= vec_i.depth;
      table_qam_q[vec_i.vid] <= vec_i.qam;
      table_zt_q[vec_i.vid] <= vec_i.zt;
      table_row_q[vec_i.vid] <= vec_i.row[MaxLayers-2:0];
      table_rad_q[vec_i.vid] <= vec_i.radius;
      table_l_q[vec_i.vid] <= vec_l;
      setup_l_q <= vec_l;
    end
    if (setup_busy_q || setup_write_q) begin
      setup_product_q[0] <= (2 * LttW)'(setup_l_q) * (2 * LttW)'(setup_factor);
      for (int i = 1; i < 4; i++) begin
        setup_product_q[i] <= (2 * LttW)'(setup_l_q) * (2 * LttW)
            '(pra_ring_table::ring_sqrt(table_qam_q[setup_vid_q], 5'(4 * setup_round_q + i)));
      end
    end
    if (setup_busy_q) begin
      setup_write_round_q <= ($clog2(SetupRounds))'(setup_round_q);
      if (setup_round_q == 0) begin
        table_odd_q[setup_vid_q][0] <= (setup_odd_l << 1) + setup_odd_l;
        table_odd_q[setup_vid_q][1] <= (setup_odd_l << 2) + setup_odd_l;
        table_odd_q[setup_vid_q][2] <= (setup_odd_l << 3) - setup_odd_l;
      end
    end
    if (setup_write_q) begin
      for (int i = 0; i < 4; i++) begin
        table_radius_q[setup_vid_q][4*setup_write_round_q+i] <=
            MagW'(((LttW + SqrtTabW)'(setup_product_q[i]) + (LttW + SqrtTabW)'(1 << 25)) >> 26);
      end
    end
    if (l2_write_q) begin
      table_l2_q[setup_vid_q] <= L2W'((setup_product_q[0] + (2 * LttW)'(1 << 23)) >> 24);
    end
  end

  // PIPELINE CONTROL
  logic advance;
  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][StageCtxW-1:0] vid_q;
  logic [Stages-1:0] last_q;
  pra_path_t [Stages-1:0] path_q;
  logic s0_move;
  logic s0_ready_q;
  logic surv_take;
  logic [StageCtxW-1:0] s0_vid_next;
  logic dealt;

  // The table ready bit of the survivor in S0 is kept in a flop of its own.
  // Selecting it with vid_q[0], which also selects the S1 tables, put the
  // fanout buffers of vid_q[0] on the path to surv_ready_o.
  assign advance = !valid_q[Stages-1] || dealt;
  assign s0_move = advance && valid_q[0] && s0_ready_q;
  assign surv_ready_o = live_q && (!valid_q[0] || s0_move);
  assign surv_take = surv_ready_o && surv_valid_i;
  assign s0_vid_next = surv_take ? surv_i.vid : vid_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      s0_ready_q <= 1'b0;
    end else begin
      s0_ready_q <= table_ready_d[s0_vid_next];
      if (surv_ready_o) valid_q[0] <= surv_valid_i;
      if (advance) begin
        valid_q[1] <= s0_move;
        valid_q[Stages-1:2] <= valid_q[Stages-2:1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (surv_take) begin
      vid_q[0]  <= surv_i.vid;
      last_q[0] <= surv_i.last;
      path_q[0] <= surv_i.path;
    end
    if (advance) begin
      vid_q[Stages-1:1]  <= vid_q[Stages-2:0];
      last_q[Stages-1:1] <= last_q[Stages-2:0];
      path_q[Stages-1:1] <= path_q[Stages-2:0];
    end
  end

  // S1 ROW OF THE CONTEXT
  // The row is taken from the vector tables and registered before the
  // products, because the select of the context sits behind the fanout of
  // vid_q[0].
  pra_cplx_l_t [MaxLayers-2:0] row_q;
  logic signed [DW-1:0] dist_q;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int j = 0; j < MaxLayers - 1; j++) begin
        row_q[j] <= j < int'(table_depth_q[vid_q[0]]) ? table_row_q[vid_q[0]][j] : '0;
      end
      dist_q <= DW'($signed(
          {1'b0, table_rad_q[vid_q[0]]}
      )) - DW'($signed(
          {1'b0, path_q[0].metric}
      ));
    end
  end

  // S2 PARTIAL SUMS
  // Four partial sums per part, of two depths each
  logic signed [PcWideW-1:0] part_re_q[4];
  logic signed [PcWideW-1:0] part_im_q[4];

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int g = 0; g < 3; g++) begin
        part_re_q[g] <= odd_term(
            row_q[2*g].re, path_q[1].sym[2*g][7:4], 1'b1
        ) + odd_term(
            row_q[2*g].im, path_q[1].sym[2*g][3:0], 1'b0
        ) + odd_term(
            row_q[2*g+1].re, path_q[1].sym[2*g+1][7:4], 1'b1
        ) + odd_term(
            row_q[2*g+1].im, path_q[1].sym[2*g+1][3:0], 1'b0
        );
        part_im_q[g] <= odd_term(
            row_q[2*g].re, path_q[1].sym[2*g][3:0], 1'b1
        ) + odd_term(
            row_q[2*g].im, path_q[1].sym[2*g][7:4], 1'b1
        ) + odd_term(
            row_q[2*g+1].re, path_q[1].sym[2*g+1][3:0], 1'b1
        ) + odd_term(
            row_q[2*g+1].im, path_q[1].sym[2*g+1][7:4], 1'b1
        );
      end
      part_re_q[3] <= odd_term(
          row_q[6].re, path_q[1].sym[6][7:4], 1'b1
      ) + odd_term(
          row_q[6].im, path_q[1].sym[6][3:0], 1'b0
      ) + (PcWideW'(table_zt_q[vid_q[1]].re) <<< 3);
      part_im_q[3] <= odd_term(
          row_q[6].re, path_q[1].sym[6][3:0], 1'b1
      ) + odd_term(
          row_q[6].im, path_q[1].sym[6][7:4], 1'b1
      ) + (PcWideW'(table_zt_q[vid_q[1]].im) <<< 3);
    end
  end

  // S3 AND S4 PC
  // S3 adds the rounding term with the partial sums, and S4 shifts and
  // saturates.
  logic signed [PcWideW-1:0] wide_re_q;
  logic signed [PcWideW-1:0] wide_im_q;
  logic signed [PcW-1:0] pc_re_q;
  logic signed [PcW-1:0] pc_im_q;

  function automatic logic signed [PcW-1:0] saturate_pc(logic signed [PcWideW-1:0] value);
    logic signed [PcWideW-1:0] shifted;
    shifted = value >>> 4;
    if (shifted > PcWideW'(2 ** (PcW - 1) - 1)) return {1'b0, {(PcW - 1) {1'b1}}};
    if (shifted < -PcWideW'(2 ** (PcW - 1))) return {1'b1, {(PcW - 1) {1'b0}}};
    return PcW'(shifted);
  endfunction

  always_ff @(posedge clk_i) begin
    if (advance) begin
      wide_re_q <= part_re_q[0] + part_re_q[1] + part_re_q[2] + part_re_q[3] + PcWideW'(8);
      wide_im_q <= part_im_q[0] + part_im_q[1] + part_im_q[2] + part_im_q[3] + PcWideW'(8);
      pc_re_q   <= saturate_pc(wide_re_q);
      pc_im_q   <= saturate_pc(wide_im_q);
    end
  end

  // DELAY TO THE PRODUCTS
  // Pc is carried to S16, and q, pc2 and the nearest point are formed in
  // S17. Pc takes 48 bits a stage and the three values 86.
  localparam int unsigned PcCarry = CordicOut - 4;  // S5 to S16
  logic signed [PcCarry-1:0][PcW-1:0] pc_re_d;
  logic signed [PcCarry-1:0][PcW-1:0] pc_im_d;
  logic [LttW-1:0] late_l_q;
  logic [2:0][NearW-2:0] late_odd_q;
  pra_qam_e late_qam_q;

  // The vector values of S17 are taken at S16 by vid_q[15], to keep them off
  // the fanout of vid_q[16], which selects the ring radii.
  always_ff @(posedge clk_i) begin
    if (advance) begin
      pc_re_d <= {pc_re_d[PcCarry-2:0], pc_re_q};
      pc_im_d <= {pc_im_d[PcCarry-2:0], pc_im_q};
      late_l_q <= table_l_q[vid_q[CordicOut-1]];
      late_odd_q <= table_odd_q[vid_q[CordicOut-1]];
      late_qam_q <= table_qam_q[vid_q[CordicOut-1]];
    end
  end

  // S17 Q, PC2 AND NEAREST POINT
  localparam int unsigned ProdW = LttW + PcW + 1;
  localparam int unsigned ShiftedW = PcW + 4;
  localparam int unsigned MagnitudeW = PcW - 1;
  localparam int unsigned SquareW = 2 * PcW + 1;
  logic [LttW-1:0] late_l;
  logic signed [PcW-1:0] late_re;  // Pc at S16
  logic signed [PcW-1:0] late_im;
  logic signed [ProdW-1:0] q_wide_re;
  logic signed [ProdW-1:0] q_wide_im;
  logic [SquareW-1:0] square_sum;
  logic [NearCount-1:0] above_re;
  logic [NearCount-1:0] above_im;
  logic [NearCount-1:0] below_re;
  logic [NearCount-1:0] below_im;
  logic signed [ShiftedW-1:0] shifted_re;
  logic signed [ShiftedW-1:0] shifted_im;
  logic signed [QW-1:0] q_re_q;
  logic signed [QW-1:0] q_im_q;
  logic [Pc2W-1:0] pc2_q;
  logic [SymW-1:0] near_sym_q;
  pra_qam_e near_qam;

  logic [NearCount-1:0][NearW-1:0] near_bound;  // l times 2, 4, ..., 14

  // With l < 2 and |Pc| <= 32, q stays inside s6.18, so it needs no saturation.
  function automatic logic signed [ProdW-1:0] round_q(logic signed [ProdW-1:0] value);
    return (value + ProdW'(1 << 21)) >>> 22;
  endfunction

  // x^2 with every cross product taken once. With s the sign and
  // a = x ^ s, |x| = a + s and x^2 = a^2 + s (2 a + 1).
  function automatic logic [SquareW-1:0] square(logic signed [PcW-1:0] value);
    logic [MagnitudeW-1:0] a;
    logic sign;
    logic [SquareW-1:0] sum;
    sign = value[PcW-1];
    a = MagnitudeW'(value) ^ {MagnitudeW{sign}};
    sum = sign ? (SquareW'(a) << 1) | SquareW'(1) : '0;
    for (int i = 0; i < MagnitudeW; i++) begin
      sum = sum + (a[i] ? (SquareW'(1) << (2 * i)) | ((SquareW'(a) >> (i + 1)) << (2 * i + 2)) : '0);
    end
    return sum;
  endfunction

  // Slicer index (x + 15) / 2 from the bounds inside the constellation
  function automatic logic [3:0] slice(pra_qam_e qam, logic zero, logic [NearCount-1:0] above,
                                       logic [NearCount-1:0] below);
    logic [3:0] count;
    logic [3:0] half;
    half  = 4'((qam_max_coord(qam) - 1) / 2);
    count = {3'b0, zero};
    for (int m = 0; m < NearCount; m++) begin
      if (4'(m) < half) count = count + {3'b0, above[m]} + {3'b0, below[m]};
    end
    return 4'd7 - half + count;
  endfunction

  assign late_l = late_l_q;
  assign late_re = pc_re_d[PcCarry-1];
  assign late_im = pc_im_d[PcCarry-1];
  assign near_qam = late_qam_q;
  assign near_bound[0] = NearW'(late_l) << 1;
  assign near_bound[1] = NearW'(late_l) << 2;
  assign near_bound[2] = NearW'(late_odd_q[0]) << 1;
  assign near_bound[3] = NearW'(late_l) << 3;
  assign near_bound[4] = NearW'(late_odd_q[1]) << 1;
  assign near_bound[5] = NearW'(late_odd_q[0]) << 2;
  assign near_bound[6] = NearW'(late_odd_q[2]) << 1;
  assign shifted_re = ShiftedW'(late_re) <<< 4;
  assign shifted_im = ShiftedW'(late_im) <<< 4;
  assign q_wide_re = round_q($signed({1'b0, late_l}) * late_re);
  assign q_wide_im = round_q($signed({1'b0, late_l}) * late_im);
  assign square_sum = square(late_re) + square(late_im) + SquareW'(1 << 19);

  always_comb begin
    for (int m = 0; m < NearCount; m++) begin
      above_re[m] = shifted_re >= $signed({1'b0, near_bound[m]});
      above_im[m] = shifted_im >= $signed({1'b0, near_bound[m]});
      below_re[m] = shifted_re >= -$signed({1'b0, near_bound[m]});
      below_im[m] = shifted_im >= -$signed({1'b0, near_bound[m]});
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      q_re_q <= QW'(q_wide_re);
      q_im_q <= QW'(q_wide_im);
      pc2_q <= Pc2W'(square_sum >> 20);
      near_sym_q <= {
        slice(near_qam, late_re >= 0, above_re, below_re),
        slice(near_qam, late_im >= 0, above_im, below_im)
      };
    end
  end

  // INTEGER SQUARE ROOT
  // The first two result bits are formed together in S2, where the partial
  // remainder is still narrow, then one bit a stage up to S16.
  localparam int unsigned RootSteps = RadicandW / 2;
  logic [RadicandW-1:0] radicand;
  logic [RootSteps:2][RadicandW-1:0] rem_q;
  logic [RootSteps:2][RadicandW-1:0] root_q;
  logic [RootSteps:2] dist_ok_q;
  logic [RadicandW-1:0] pair_rem;
  logic [RadicandW-1:0] pair_root;

  assign radicand = dist_q < 0 ? '0 : RadicandW'(dist_q) << 8;

  // Restoring square-root step
  // The remainder after step i is below 2^(32 - i), so its upper bits are
  // cleared and synthesis drops them from the later stages.
  function automatic logic [2*RadicandW-1:0] root_step(logic [RadicandW-1:0] remainder,
                                                       logic [RadicandW-1:0] partial, int step);
    logic [RadicandW-1:0] bit_value;
    logic [RadicandW-1:0] trial;
    logic [RadicandW-1:0] keep;
    bit_value = RadicandW'(1) << (RadicandW - 2 - 2 * step);
    keep = RadicandW'((64'(1) << (RadicandW - step)) - 64'(1));
    trial = partial | bit_value;
    if (remainder >= trial) return {(remainder - trial) & keep, (partial >> 1) | bit_value};
    return {remainder & keep, partial >> 1};
  endfunction

  always_comb begin
    {pair_rem, pair_root} = root_step(radicand, '0, 0);
    {pair_rem, pair_root} = root_step(pair_rem, pair_root, 1);
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      rem_q[2] <= pair_rem;
      root_q[2] <= pair_root;
      dist_ok_q[2] <= dist_q >= 0;
      for (int i = 2; i < RootSteps; i++) begin
        {rem_q[i+1], root_q[i+1]} <= root_step(rem_q[i], root_q[i], i);
        dist_ok_q[i+1] <= dist_ok_q[i];
      end
    end
  end

  // CORDIC, S5 TO S16
  logic [  MagW-1:0] mag;
  logic [AngleW-1:0] theta;

  pra_cordic u_cordic (
      .clk_i    (clk_i),
      .advance_i(advance),
      .re_i     (pc_re_q),
      .im_i     (pc_im_q),
      .mag_o    (mag),
      .theta_o  (theta)
  );

  // S17 RING COMPARES
  localparam int unsigned BoundW = MagW + 2;
  pra_qam_e ring_qam;
  logic signed [BoundW-1:0] low_bound;
  logic signed [BoundW-1:0] high_bound;
  logic [RingCntW-1:0] reach_first;
  logic [RingCntW-1:0] reach_end;
  logic [RingCntW-1:0] reach_first_q;
  logic [RingCntW-1:0] reach_end_q;
  logic [MaxRings-1:0] below_q;
  logic [AngleW-1:0] theta_q;

  assign ring_qam   = table_qam_q[vid_q[CordicOut]];
  assign low_bound  = $signed(BoundW'(mag)) - $signed(BoundW'(RootW'(root_q[RootSteps])));
  assign high_bound = $signed(BoundW'(mag)) + $signed(BoundW'(RootW'(root_q[RootSteps])));

  // R_k never decreases with k, so the reached rings are the interval from
  // the first ring at or above the low bound to the first one above the high
  // bound, and a slot keeps the two ends instead of a mask.
  always_comb begin
    reach_first = ring_count(ring_qam);
    reach_end   = ring_count(ring_qam);
    for (int k = MaxRings - 1; k >= 0; k--) begin
      if (6'(k) < ring_count(ring_qam)) begin
        if ($signed(BoundW'(table_radius_q[vid_q[CordicOut]][k])) >= low_bound)
          reach_first = RingCntW'(k);
        if ($signed(BoundW'(table_radius_q[vid_q[CordicOut]][k])) > high_bound)
          reach_end = RingCntW'(k);
      end
    end
    if (!dist_ok_q[RootSteps]) reach_end = '0;
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      reach_first_q <= reach_first;
      reach_end_q   <= reach_end;
      for (int k = 0; k < MaxRings; k++) begin
        below_q[k] <= table_radius_q[vid_q[CordicOut]][k] < mag;
      end
      theta_q <= theta;
    end
  end

  // S18 TOKEN
  localparam int unsigned Last = Stages - 1;
  pra_ext_token_t token_q;
  logic [StageCtxW-1:0] vid17;
  logic [RingCntW-1:0] k0;

  assign vid17 = vid_q[Last-1];

  always_comb begin
    k0 = ring_count(table_qam_q[vid17]);
    for (int k = MaxRings - 1; k >= 0; k--) begin
      if (6'(k) < ring_count(table_qam_q[vid17]) && !below_q[k]) k0 = RingCntW'(k);
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      token_q.vid <= vid_q[Last-1];
      token_q.eoa <= 1'b0;
      token_q.path <= path_q[Last-1];
      token_q.q_re <= q_re_q;
      token_q.q_im <= q_im_q;
      token_q.pc2 <= pc2_q;
      token_q.theta <= table_nearest_q[vid17] ? {near_sym_q, (AngleW - SymW)'(0)} : theta_q;
      token_q.margin <= DW'($signed(
          {1'b0, table_rad_q[vid17]}
      )) - DW'($signed(
          {1'b0, path_q[Last-1].metric}
      ));
      token_q.reach_first <= reach_first_q;
      token_q.reach_end <= reach_end_q;
      token_q.k0 <= k0;
    end
  end

  // VECTOR VALUES FOR THE PS BLOCKS
  // A slot reads these by its vid. No stage vector can replace them while a
  // survivor of that vid is in a slot, because the next vector of a vid waits
  // for the report of its attempt.
  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      ctx_o[c].root = table_root_q[c];
      ctx_o[c].nearest = table_nearest_q[c];
      ctx_o[c].force_pass = table_rad_q[c] == MetricMax;
      ctx_o[c].depth = table_depth_q[c];
      ctx_o[c].qam = table_qam_q[c];
      ctx_o[c].l2 = table_l2_q[c];
    end
  end

  // DEALER
  logic [$clog2(Blocks)-1:0] deal_q;
  logic eoa_pending_q;
  logic [StageCtxW-1:0] eoa_vid_q;
  logic [Blocks-1:0] target;
  pra_ext_token_t eoa_token;

  always_comb begin
    eoa_token = '0;
    eoa_token.vid = eoa_vid_q;
    eoa_token.eoa = 1'b1;
    target = '0;
    if (eoa_pending_q) target = '1;
    else if (valid_q[Last] && table_nearest_q[vid_q[Last]]) target[0] = 1'b1;
    else if (valid_q[Last] && table_root_q[vid_q[Last]]) target = '1;
    else if (valid_q[Last]) target[deal_q] = 1'b1;
  end

  assign dealt = !eoa_pending_q && valid_q[Last] && ((target & token_room_i) == target);
  assign token_push_o = ((target & token_room_i) == target) ? target : '0;
  assign token_o = eoa_pending_q ? eoa_token : token_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deal_q <= '0;
      eoa_pending_q <= 1'b0;
      eoa_vid_q <= '0;
    end else if (eoa_pending_q) begin
      if (&token_room_i) eoa_pending_q <= 1'b0;
    end else if (dealt) begin
      if (last_q[Last]) begin
        deal_q <= '0;
        eoa_pending_q <= 1'b1;
        eoa_vid_q <= vid_q[Last];
      end else if (!table_root_q[vid_q[Last]] && !table_nearest_q[vid_q[Last]]) begin
        deal_q <= deal_q == ($bits(deal_q))'(Blocks - 1) ? '0 : deal_q + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [MaxRings-1:0] reach_mask_q;
  logic [MaxRings-1:0] reach_span;

  always_ff @(posedge clk_i) begin
    if (advance) begin
      for (int k = 0; k < MaxRings; k++) begin
        reach_mask_q[k] <= dist_ok_q[RootSteps] && 6'(k) < ring_count(ring_qam) &&
            $signed(BoundW'(table_radius_q[vid_q[CordicOut]][k])) >= low_bound &&
            $signed(BoundW'(table_radius_q[vid_q[CordicOut]][k])) <= high_bound;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < MaxRings; k++) begin
      reach_span[k] = 6'(k) >= reach_first_q && 6'(k) < reach_end_q;
    end
  end

  a_reach_interval :
  assert property (@(posedge clk_i) disable iff (sva_off)
      valid_q[Last-1] |-> reach_span == reach_mask_q);

  logic [Contexts-1:0] l2_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l2_done_q <= '0;
    end else begin
      if (vec_take) l2_done_q[vec_i.vid] <= 1'b0;
      if (l2_write_q) l2_done_q[setup_vid_q] <= 1'b1;
    end
  end

  a_l2_before_deal :
  assert property (@(posedge clk_i) disable iff (sva_off) dealt |-> l2_done_q[vid_q[Last]]);
  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (sva_off) (token_push_o & ~token_room_i) == '0);
  a_s0_ready_tracks_table :
  assert property (@(posedge clk_i) disable iff (sva_off)
      valid_q[0] |-> s0_ready_q == table_ready_q[vid_q[0]]);
  a_table_ready_at_use :
  assert property (@(posedge clk_i) disable iff (sva_off) s0_move |-> table_ready_q[vid_q[0]]);
  a_setup_not_overlapped :
  assert property (@(posedge clk_i) disable iff (sva_off) vec_take |-> !setup_busy_q);
  a_pc2_exact :
  assert property (@(posedge clk_i) disable iff (sva_off)
      advance && valid_q[CordicOut] |->
      64'(square_sum) == 64'(late_re * late_re) + 64'(late_im * late_im) + 64'(1 << 19));
  a_q_fits :
  assert property (@(posedge clk_i) disable iff (sva_off)
      advance && valid_q[CordicOut] |->
      q_wide_re == ProdW'(QW'(q_wide_re)) && q_wide_im == ProdW'(QW'(q_wide_im)));
`endif

endmodule
