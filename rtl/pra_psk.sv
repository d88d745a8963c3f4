// PSK unit with its ring setup and two-cycle point walk.
module pra_psk
  import pra_pkg::*;
  import pra_extend_pkg::*;
#(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter int unsigned Block = 0,
    parameter bit Inward = 1'b0,  // unit B
    localparam int unsigned Contexts = 1 << StageCtxW
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic            [SurvSlots-1:0] slot_todo_i,
    input  pra_ext_ctx_t    [ Contexts-1:0] ctx_i,
    input  pra_ext_setup_t  [SurvSlots-1:0] setup_i,
    input  pra_ext_q_t      [SurvSlots-1:0] q_i,
    output logic                            setup_done_o,
    output logic            [SurvSlotW-1:0] setup_slot_o,
    output logic                            result_valid_o,
    output pra_ext_result_t                 result_o,
    input  logic                            result_pop_i
);

  localparam int unsigned Units = 2 * Cfg.ps_blocks;
  localparam int unsigned FirstRing = 2 * Block + (Inward ? 1 : 0);
  localparam int unsigned DescDepth = 4;
  localparam int unsigned ResultDepth = 6;
  localparam int unsigned ResultCountW = $clog2(ResultDepth + 1);
  localparam int unsigned ResultPtrW = $clog2(ResultDepth);
  localparam int unsigned SetupStages = 4;
  localparam int unsigned RingIndexW = RingCntW + 1;  // signed ring index
  localparam int unsigned ProdW = EnergyW + 6;

  typedef enum logic [1:0] {
    KindRing,
    KindPoint,
    KindDone
  } kind_e;

  typedef enum logic [1:0] {
    SeqIdle,
    SeqRings,
    SeqPoint,
    SeqDone
  } seq_e;

  logic sva_off;

  assign sva_off = !rst_ni;

  // RING SEQUENCE
  seq_e seq_q;
  logic [SurvSlotW-1:0] seq_slot_q;
  logic signed [RingIndexW-1:0] seq_ring_q;
  logic [SetupStages-1:0] stage_valid_q;
  logic [$clog2(DescDepth+1)-1:0] desc_count_q;
  logic credit;
  logic issue;
  kind_e issue_kind;
  logic issue_skip;
  logic ring_ok;
  logic [RingIndexW-1:0] ring_limit;

  assign credit = 32'(desc_count_q) + 32'($countones(stage_valid_q)) < DescDepth;
  logic seq_root;
  logic seq_nearest;

  assign seq_root = ctx_i[setup_i[seq_slot_q].vid].root;
  assign seq_nearest = ctx_i[setup_i[seq_slot_q].vid].nearest;
  assign ring_limit = RingIndexW'(ring_count(ctx_i[setup_i[seq_slot_q].vid].qam));
  assign ring_ok = seq_ring_q >= $signed(
      {1'b0, setup_i[seq_slot_q].reach_first}
  ) && seq_ring_q < $signed(
      {1'b0, setup_i[seq_slot_q].reach_end}
  );

  always_comb begin
    issue = 1'b0;
    issue_skip = 1'b0;
    issue_kind = KindDone;
    if (credit) begin
      unique case (seq_q)
        SeqRings: begin
          if (seq_root) begin
            if (seq_ring_q >= $signed(ring_limit)) begin
              issue = 1'b1;
            end else if (ring_ok) begin
              issue = 1'b1;
              issue_kind = KindRing;
            end else begin
              issue_skip = 1'b1;
            end
          end else begin
            issue = 1'b1;
            if (ring_ok) issue_kind = KindRing;
          end
        end
        SeqPoint: begin
          issue = 1'b1;
          issue_kind = KindPoint;
        end
        SeqDone: issue = 1'b1;
        default: ;
      endcase
    end
  end

  assign setup_done_o = issue && issue_kind == KindDone;
  assign setup_slot_o = seq_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqIdle;
      seq_slot_q <= '0;
      seq_ring_q <= '0;
    end else begin
      unique case (seq_q)
        SeqIdle: begin
          if (slot_todo_i[seq_slot_q]) begin
            if (setup_i[seq_slot_q].eoa) begin
              seq_q <= SeqDone;
            end else if (seq_nearest) begin
              seq_q <= Inward ? SeqDone : SeqPoint;
            end else if (seq_root) begin
              seq_q <= SeqRings;
              seq_ring_q <= RingIndexW'(FirstRing);
            end else begin
              seq_q <= SeqRings;
              seq_ring_q <= Inward ? $signed(
                  {1'b0, setup_i[seq_slot_q].k0}
              ) - RingIndexW'(1) : $signed(
                  {1'b0, setup_i[seq_slot_q].k0}
              );
            end
          end
        end
        SeqPoint: if (issue) seq_q <= SeqDone;
        default: begin
          if (issue && issue_kind == KindDone) begin
            seq_q <= SeqIdle;
            seq_slot_q <= next_slot(seq_slot_q);
          end else if (issue || issue_skip) begin
            if (seq_root) seq_ring_q <= seq_ring_q + RingIndexW'(Units);
            else if (Inward) seq_ring_q <= seq_ring_q - RingIndexW'(1);
            else seq_ring_q <= seq_ring_q + RingIndexW'(1);
          end
        end
      endcase
    end
  end

  // SETUP PIPELINE
  // G1 ring and slot, G2 table and start point, G3 energy, G4 queue write
  kind_e [2:1] kind_q;
  logic [2:1][SurvSlotW-1:0] slot_q;
  logic [RingW-1:0] ring_q;
  logic [2:0] quarter_q;
  logic [7:0] key_q;
  logic [1:0] quad0_q;
  logic [1:0] index0_q;
  logic [8:0] rho2_q;
  pra_ext_ring_t desc_d;
  pra_ext_ring_t [SetupStages-1:2] desc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= '0;
    else stage_valid_q <= {stage_valid_q[SetupStages-2:0], issue};
  end

  always_ff @(posedge clk_i) begin
    kind_q[1] <= issue_kind;
    slot_q[1] <= seq_slot_q;
    ring_q <= RingW'(seq_ring_q);
    kind_q[2] <= kind_q[1];
    slot_q[2] <= slot_q[1];
  end

  // G2 ring constants and start point
  logic [2:0] quarter;
  logic [7:0] key;
  logic [2:0][QuarterAngleW-1:0] mid;
  logic [1:0] index0;
  logic [1:0] quad0;
  logic [8:0] rho2;
  logic signed [4:0] near_re;
  logic signed [4:0] near_im;
  logic [3:0] near_a;
  logic [3:0] near_b;

  assign near_re = sym_coord(setup_i[slot_q[1]].theta[AngleW-1-:4]);
  assign near_im = sym_coord(setup_i[slot_q[1]].theta[AngleW-5-:4]);

  always_comb begin
    quarter = pra_ring_table::ring_quarter(ctx_i[setup_i[slot_q[1]].vid].qam, ring_q);
    key = 8'(ring_q);
    mid = pra_ring_table::ring_mid(ctx_i[setup_i[slot_q[1]].vid].qam, ring_q);
    rho2 = pra_ring_table::ring_rho2(ctx_i[setup_i[slot_q[1]].vid].qam, ring_q);
    quad0 = setup_i[slot_q[1]].theta[AngleW-1-:2];
    index0 = '0;
    for (int j = 0; j < 3; j++) begin
      if (3'(j) < quarter - 3'd1 && setup_i[slot_q[1]].theta[QuarterAngleW-1:0] >= mid[j])
        index0 = index0 + 2'd1;
    end

    // The nearest point becomes a one-point ring in its own quadrant.
    if (kind_q[1] == KindPoint) begin
      unique case ({
        near_re < 0, near_im < 0
      })
        2'b00: begin
          quad0  = 2'd0;
          near_a = 4'(near_re);
          near_b = 4'(near_im);
        end
        2'b10: begin
          quad0  = 2'd1;
          near_a = 4'(near_im);
          near_b = 4'(-near_re);
        end
        2'b11: begin
          quad0  = 2'd2;
          near_a = 4'(-near_re);
          near_b = 4'(-near_im);
        end
        default: begin
          quad0  = 2'd3;
          near_a = 4'(-near_im);
          near_b = 4'(near_re);
        end
      endcase
      quarter = 3'd1;
      index0 = '0;
      key = {near_a, near_b};
      rho2 = 9'(near_a * near_a) + 9'(near_b * near_b);
    end else begin
      near_a = '0;
      near_b = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    quarter_q <= quarter;
    key_q <= key;
    quad0_q <= quad0;
    index0_q <= index0;
    rho2_q <= rho2;
  end

  // G3 ring energy
  // pc2 + ((l2 rho2 + 8) >> 4) is formed as (16 pc2 + l2 rho2 + 8) >> 4,
  // which is the same value from one product and one adder.
  always_comb begin
    desc_d = '0;
    desc_d.done = kind_q[2] == KindDone;
    desc_d.eoa = setup_i[slot_q[2]].eoa;
    desc_d.slot = slot_q[2];
    desc_d.force_pass = ctx_i[setup_i[slot_q[2]].vid].force_pass || kind_q[2] == KindPoint;
    desc_d.dist_ok = setup_i[slot_q[2]].margin >= 0;
    desc_d.quarter = quarter_q;
    desc_d.point = kind_q[2] == KindPoint;
    desc_d.key = key_q;
    desc_d.quad0 = quad0_q;
    desc_d.index0 = index0_q;
    desc_d.energy = EnergyW'(((ProdW'(setup_i[slot_q[2]].pc2) << 4) +
        ProdW'(ctx_i[setup_i[slot_q[2]].vid].l2) * ProdW'(rho2_q) + ProdW'(8)) >> 4);
  end

  always_ff @(posedge clk_i) begin
    desc_q[2] <= desc_d;
    desc_q[3] <= desc_q[2];
  end

  // DESCRIPTOR QUEUE
  pra_ext_ring_t desc_mem_q[DescDepth];
  logic [$clog2(DescDepth)-1:0] desc_wr_q;
  logic [$clog2(DescDepth)-1:0] desc_rd_q;
  logic desc_push;
  logic desc_pop;
  pra_ext_ring_t desc_head;

  assign desc_push = stage_valid_q[SetupStages-1];
  assign desc_head = desc_mem_q[desc_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_wr_q <= '0;
      desc_rd_q <= '0;
      desc_count_q <= '0;
    end else begin
      if (desc_push) desc_wr_q <= desc_wr_q + 1'b1;
      if (desc_pop) desc_rd_q <= desc_rd_q + 1'b1;
      desc_count_q <= desc_count_q + {2'b0, desc_push} - {2'b0, desc_pop};
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_push) desc_mem_q[desc_wr_q] <= desc_q[SetupStages-1];
  end

  // WALK
  // A point of one side is selected while the other side's point is in its
  // compare cycle, so each side still closes its own loop in two cycles. The
  // select waits one cycle when the next point depends on the compare.
  typedef enum logic [1:0] {
    SideStart,
    SidePlus,
    SideMinus
  } side_e;

  // The ring's points are looked up at load, so point and key are not read
  // from the loaded descriptor.
  /* verilator lint_off UNUSEDSIGNAL */
  pra_ext_ring_t walk_ring_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0][3:0] base_re_q;  // first-quadrant points of the ring
  logic [3:0][3:0] base_im_q;
  logic signed [ThrW-1:0] walk_bias_q;  // 1 - 2 (energy - margin)
  logic signed [DW:0] walk_base_q;  // 1 + 2 margin
  pra_ext_q_t walk_q_q;
  logic ring_valid_q;
  logic compare_valid_q;
  logic first_q;
  logic plus_next_q;
  logic plus_on_q;
  logic minus_on_q;
  logic [PointW-1:0] plus_count_q;
  logic [PointW-1:0] minus_count_q;
  logic [1:0] plus_quad_q;
  logic [1:0] plus_index_q;
  logic [1:0] minus_quad_q;
  logic [1:0] minus_index_q;
  side_e side_q;
  logic signed [MultW-1:0] term_re_q;
  logic signed [MultW-1:0] term_im_q;
  logic carry_re_q;
  logic carry_im_q;
  logic [SymW-1:0] sym_q;
  logic [1:0] result_valid_d;  // M1 and M2
  logic [ResultCountW-1:0] result_count_q;
  logic result_credit;
  logic done_credit;
  logic load_ring;
  logic emit_done;

  assign result_credit = 32'(result_count_q) + 32'($countones(
      result_valid_d
  )) + 32'(compare_valid_q) < ResultDepth;
  assign done_credit = 32'(result_count_q) + 32'($countones(result_valid_d)) < ResultDepth;

  // Loop compare
  // The compare S + bias >= 0 is one carry-save level and one adder. The
  // second carry-in is handled by testing for -1, to keep it off the adder.
  logic signed [SumW-1:0] operand_re;
  logic signed [SumW-1:0] operand_im;
  logic signed [SumW-1:0] operand_bias;
  logic [SumW-1:0] save_sum;
  logic [SumW-1:0] save_carry;
  logic [SumW-1:0] total;
  logic pass;
  logic plus_pending;
  logic minus_pending;
  logic plus_on_now;
  logic minus_on_now;
  logic ring_done;

  assign operand_re = SumW'(term_re_q);
  assign operand_im = SumW'(term_im_q);
  assign operand_bias = SumW'(walk_bias_q);
  assign save_sum = operand_re ^ operand_im ^ operand_bias;
  assign save_carry = {
    (SumW - 1)'((operand_re & operand_im) | (operand_re & operand_bias) |
                (operand_im & operand_bias)),
    carry_re_q
  };
  assign total = save_sum + save_carry;
  assign pass = walk_ring_q.force_pass ||
      (walk_ring_q.dist_ok && (!total[SumW-1] || (carry_im_q && &total)));

  assign plus_pending = compare_valid_q && side_q == SidePlus;
  assign minus_pending = compare_valid_q && side_q == SideMinus;
  assign plus_on_now = plus_on_q && !(plus_pending && !pass);
  assign minus_on_now = minus_on_q && !(minus_pending && !pass);
  assign ring_done = ring_valid_q && !first_q && !plus_on_now && !minus_on_now;

  // Point selection
  logic select;
  side_e side;
  logic [1:0] quad;
  logic [1:0] index;
  logic [3:0] coord_a;
  logic [3:0] coord_b;
  logic [3:0] mag_re;
  logic [3:0] mag_im;
  logic sign_re;
  logic sign_im;

  always_comb begin
    select = 1'b0;
    side   = SideStart;
    if (first_q) begin
      select = 1'b1;
    end else if (plus_pending) begin
      select = minus_on_q;
      side   = SideMinus;
    end else if (minus_pending) begin
      select = plus_on_q;
      side   = SidePlus;
    end else if ((plus_next_q && plus_on_q) || (plus_on_q && !minus_on_q)) begin
      select = 1'b1;
      side   = SidePlus;
    end else begin
      select = minus_on_q;
      side   = SideMinus;
    end
    select = select && ring_valid_q && result_credit;

    unique case (side)
      SidePlus: begin
        quad  = plus_quad_q;
        index = plus_index_q;
      end
      SideMinus: begin
        quad  = minus_quad_q;
        index = minus_index_q;
      end
      default: begin
        quad  = walk_ring_q.quad0;
        index = walk_ring_q.index0;
      end
    endcase
    coord_a = base_re_q[index];
    coord_b = base_im_q[index];
    mag_re  = quad[0] ? coord_b : coord_a;
    mag_im  = quad[0] ? coord_a : coord_b;
    sign_re = quad == 2'd1 || quad == 2'd2;
    sign_im = quad[1];
  end

  function automatic logic [3:0] sym_index(logic [3:0] magnitude, logic negative);
    logic [4:0] biased;
    biased = negative ? 5'd15 - {1'b0, magnitude} : 5'd15 + {1'b0, magnitude};
    return 4'(biased >> 1);
  endfunction

  function automatic logic [3:0] step_index(logic [1:0] from_quad, logic [1:0] from_index,
                                            logic [2:0] points, logic up);
    if (up) begin
      return from_index == 2'(points - 3'd1) ? {from_quad + 2'd1, 2'd0} :
          {from_quad, from_index + 2'd1};
    end
    return from_index == 2'd0 ? {from_quad - 2'd1, 2'(points - 3'd1)} :
        {from_quad, from_index - 2'd1};
  endfunction

  // RING POINTS AT LOAD
  // A ring is symmetric about the diagonal, so point j of the first quadrant
  // is (a_j, a_{m-1-j}) and only the a_j are looked up.
  logic [3:0][3:0] ring_re;
  logic [3:0][3:0] ring_im;

  always_comb begin
    ring_re =
        pra_ring_table::ring_base_re(ctx_i[setup_i[desc_head.slot].vid].qam, RingW'(desc_head.key));
    ring_im = '0;
    for (int j = 0; j < 4; j++) begin
      if (3'(j) < desc_head.quarter) ring_im[j] = ring_re[2'(desc_head.quarter-3'd1-3'(j))];
    end
  end

  assign load_ring = desc_count_q != 0 && !desc_head.done && (!ring_valid_q || ring_done);
  assign emit_done = !ring_valid_q && desc_count_q != 0 && desc_head.done && done_credit;
  assign desc_pop  = load_ring || emit_done;

  // Side state
  // The count and position of a side advance when its point is selected, and
  // the side stops when that point fails its compare.
  logic [PointW-1:0] plus_count_next;
  logic [PointW-1:0] minus_count_next;
  logic [PointW-1:0] plus_limit;
  logic [PointW-1:0] minus_limit;

  assign plus_limit = {walk_ring_q.quarter, 1'b0};
  assign minus_limit = plus_limit - 1'b1;

  assign plus_count_next = plus_count_q + 1'b1;
  assign minus_count_next = minus_count_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_valid_q <= 1'b0;
      compare_valid_q <= 1'b0;
    end else begin
      if (load_ring) ring_valid_q <= 1'b1;
      else if (ring_done) ring_valid_q <= 1'b0;
      compare_valid_q <= select;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_ring) begin
      walk_ring_q <= desc_head;
      if (desc_head.point) begin
        base_re_q <= {12'b0, desc_head.key[7:4]};
        base_im_q <= {12'b0, desc_head.key[3:0]};
      end else begin
        base_re_q <= ring_re;
        base_im_q <= ring_im;
      end
      walk_base_q <= (DW + 1)'(1) + ((DW + 1)'(setup_i[desc_head.slot].margin) <<< 1);
      walk_bias_q <= ThrW'(1) -
          ((ThrW'(desc_head.energy) - ThrW'(setup_i[desc_head.slot].margin)) <<< 1);
      walk_q_q <= q_i[desc_head.slot];
      first_q <= 1'b1;
      plus_next_q <= 1'b1;
      plus_on_q <= !desc_head.point;
      minus_on_q <= !desc_head.point;
      plus_count_q <= '0;
      minus_count_q <= '0;
      {plus_quad_q, plus_index_q} <= step_index(
          desc_head.quad0, desc_head.index0, desc_head.quarter, 1'b1
      );
      {minus_quad_q, minus_index_q} <= step_index(
          desc_head.quad0, desc_head.index0, desc_head.quarter, 1'b0
      );
    end else begin
      if (plus_pending && !pass) plus_on_q <= 1'b0;
      if (minus_pending && !pass) minus_on_q <= 1'b0;
      if (select) begin
        first_q <= 1'b0;
        plus_next_q <= side != SidePlus;
        if (side == SidePlus) begin
          plus_count_q <= plus_count_next;
          plus_on_q <= plus_count_next < plus_limit;
          {plus_quad_q, plus_index_q} <= step_index(
              plus_quad_q, plus_index_q, walk_ring_q.quarter, 1'b1
          );
        end
        if (side == SideMinus) begin
          minus_count_q <= minus_count_next;
          minus_on_q <= minus_count_next < minus_limit;
          {minus_quad_q, minus_index_q} <= step_index(
              minus_quad_q, minus_index_q, walk_ring_q.quarter, 1'b0
          );
        end
      end
    end
    if (select) begin
      side_q <= side;
      term_re_q <= sign_re ? ~times(walk_q_q.re, mag_re) : times(walk_q_q.re, mag_re);
      term_im_q <= sign_im ? ~times(walk_q_q.im, mag_im) : times(walk_q_q.im, mag_im);
      carry_re_q <= sign_re;
      carry_im_q <= sign_im;
      sym_q <= {sym_index(mag_re, sign_re), sym_index(mag_im, sign_im)};
    end
  end

  // METRIC
  // M1 holds the compare sum and M2 the clamped increment, which goes into
  // the result queue. The merger adds Gamma, once per PS block.
  // The increment is clamped at 2^24 - 1, which gives the same saturated
  // metric as 2^24 because Gamma is never negative.
  localparam logic [MetricW-1:0] DeltaMax = '1;
  logic m1_done_q;
  logic m1_eoa_q;
  logic m1_pass_q;
  logic [SymW-1:0] m1_sym_q;
  logic signed [SumW-1:0] m1_total_q;  // S + bias - carry_im
  logic m1_carry_q;
  logic signed [DW:0] m1_base_q;
  logic m2_done_q;
  logic m2_eoa_q;
  logic m2_pass_q;
  logic [SymW-1:0] m2_sym_q;
  logic [MetricW-1:0] m2_delta_q;
  logic signed [SumW:0] delta;
  pra_ext_result_t result_d;

  // E - ((S + 1) >> 1) is formed as (2E - S) >> 1. The compare sum already
  // holds S + 1 - 2E + 2D, so 2E - S is taken from it and 1 + 2D.
  assign delta = ((SumW + 1)'(m1_base_q) - (SumW + 1)'(m1_total_q) - $signed(
      (SumW + 1)'(m1_carry_q)
  )) >>> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) result_valid_d <= '0;
    else result_valid_d <= {result_valid_d[0], compare_valid_q || emit_done};
  end

  always_ff @(posedge clk_i) begin
    m1_done_q  <= emit_done;
    m1_eoa_q   <= desc_head.eoa;
    m1_pass_q  <= pass;
    m1_sym_q   <= sym_q;
    m1_total_q <= total;
    m1_carry_q <= carry_im_q;
    m1_base_q  <= walk_base_q;
    m2_done_q  <= m1_done_q;
    m2_eoa_q   <= m1_eoa_q;
    m2_pass_q  <= m1_pass_q && !m1_done_q;
    m2_sym_q   <= m1_sym_q;
    if (delta < 0) m2_delta_q <= '0;
    else if (delta > (SumW + 1)'(DeltaMax)) m2_delta_q <= DeltaMax;
    else m2_delta_q <= MetricW'(delta);
  end

  // RESULT QUEUE
  pra_ext_result_t result_mem_q[ResultDepth];
  logic [ResultPtrW-1:0] result_wr_q;
  logic [ResultPtrW-1:0] result_rd_q;
  logic result_push;

  // Failing points are only counted. A child carries its point number within
  // the survivor, so the merger can restore the interleaved order.
  logic [IndexW-1:0] point_count_q;

  assign result_push = result_valid_d[1] && (m2_done_q || m2_pass_q);

  always_comb begin
    result_d.done  = m2_done_q;
    result_d.eoa   = m2_eoa_q;
    result_d.index = m2_done_q ? point_count_q : point_count_q + 1'b1;
    result_d.sym   = m2_sym_q;
    result_d.delta = m2_delta_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      point_count_q <= '0;
    end else if (result_valid_d[1]) begin
      point_count_q <= m2_done_q ? '0 : point_count_q + 1'b1;
    end
  end
  assign result_valid_o = result_count_q != 0;
  assign result_o = result_mem_q[result_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_wr_q <= '0;
      result_rd_q <= '0;
      result_count_q <= '0;
    end else begin
      if (result_push)
        result_wr_q <= result_wr_q == ResultPtrW'(ResultDepth - 1) ? '0 : result_wr_q + 1'b1;
      if (result_pop_i)
        result_rd_q <= result_rd_q == ResultPtrW'(ResultDepth - 1) ? '0 : result_rd_q + 1'b1;
      result_count_q <= result_count_q + ResultCountW'(result_push) - ResultCountW'(result_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_push) result_mem_q[result_wr_q] <= result_d;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  logic [15:0] seen_q;
  logic [ 3:0] point_index;

  assign point_index = 4'(32'(quad) * 32'(walk_ring_q.quarter) + 32'(index));

  always_ff @(posedge clk_i) begin
    if (load_ring) seen_q <= '0;
    else if (select) seen_q[point_index] <= 1'b1;
  end

  a_q_of_slot :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ring_valid_q |-> walk_q_q == q_i[walk_ring_q.slot]);
  a_point_once :
  assert property (@(posedge clk_i) disable iff (sva_off) select |-> !seen_q[point_index]);
  a_desc_no_overflow :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(desc_count_q) <= DescDepth && !(desc_pop && desc_count_q == 0));
  a_res_no_overflow :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(result_count_q) <= ResultDepth && !(result_pop_i && result_count_q == 0));
  a_ring_loaded :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ring_valid_q |-> !walk_ring_q.done && !walk_ring_q.eoa);
  a_sides_bounded :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ring_valid_q |->
      plus_count_q <= plus_limit && minus_count_q <= minus_limit);
`endif

endmodule
