// Soft-output unit of an engine: metric table, fill, scale and record.
module pra_llr #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type path_t = pra_pkg::pra_path_t,
    parameter type vec_t = pra_pkg::pra_vec_t,
    parameter type ctx_req_t = pra_pkg::pra_ctx_req_t,
    parameter type ctx_rsp_t = pra_pkg::pra_ctx_rsp_t,
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    localparam int unsigned Sorters = Cfg.ps_blocks,
    localparam int unsigned Segments = pra_pkg::MaxSegments,
    localparam int unsigned CountW = $clog2(pra_pkg::BankDepth + 1),
    localparam int unsigned AddrW = $clog2(pra_pkg::BankDepth)
) (
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
    input  logic                                                           vec_valid_i,
    output logic                                                           vec_ready_o,
    // The LLR unit uses only the header fields of the vector and the group
    // scalars of the context row, so the rest of both is left unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input  vec_t                                                           vec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                           vec_bank_i,
    input  logic     [pra_pkg::MetricW-1:0]                                vec_radius_i,
    output logic                                                           ctx_req_valid_o,
    output ctx_req_t                                                       ctx_req_o,
    input  logic                                                           ctx_req_ready_i,
    input  logic                                                           ctx_rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_rsp_t                                                       ctx_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [         Sorters-1:0][1:0]                           bank_readable_i,
    input  logic     [         Sorters-1:0][1:0][Segments-1:0][CountW-1:0] seg_count_i,
    output logic     [         Sorters-1:0]                                rd_req_o,
    output logic                                                           rd_bank_o,
    output logic     [pra_pkg::SegIdxW-1:0]                                rd_seg_o,
    output logic     [           AddrW-1:0]                                rd_index_o,
    input  path_t    [         Sorters-1:0]                                rd_data_i,
    output logic                                                           release_valid_o,
    output logic                                                           release_bank_o,
    output logic                                                           rec_valid_o,
    output rec_t                                                           rec_o,
    output logic                                                           ctx_release_valid_o,
    output logic     [  pra_pkg::SlotW-1:0]                                ctx_release_slot_o
);

  import pra_pkg::*;

  localparam int unsigned SorterIdxW = (Sorters > 1) ? $clog2(Sorters) : 1;
  localparam int unsigned GammaW = 38;
  localparam int unsigned BiasSumW = 36;
  localparam int unsigned DiffW = GammaW + 1;
  localparam int unsigned Slots = MaxBits;
  localparam int unsigned Lanes = 8;  // slots of one depth
  localparam int unsigned GapW = 5;

  typedef enum logic [1:0] {
    FrontEmpty   = 2'd0,
    FrontRequest = 2'd1,
    FrontWait    = 2'd2,
    FrontFull    = 2'd3
  } front_state_e;

  // RESET RELEASE
  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // FRONT REGISTER AND CONTEXT READ
  front_state_e front_state_q;
  logic front_bank_q;
  logic [MetricW-1:0] front_radius_q;
  /* verilator lint_off UNUSEDSIGNAL */
  vec_t front_vec_q;
  pra_ctx_grp_t front_grp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_go;

  assign vec_ready_o = live_q && (front_state_q == FrontEmpty);
  assign ctx_req_valid_o = (front_state_q == FrontRequest);
  assign ctx_req_o.slot = front_vec_q.slot;
  assign ctx_req_o.depth = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_state_q <= FrontEmpty;
    end else begin
      unique case (front_state_q)
        FrontEmpty: begin
          if (vec_valid_i && vec_ready_o) begin
            front_state_q <= FrontRequest;
          end
        end
        FrontRequest: begin
          if (ctx_req_ready_i) begin
            front_state_q <= FrontWait;
          end
        end
        FrontWait: begin
          if (ctx_rsp_valid_i) begin
            front_state_q <= FrontFull;
          end
        end
        default: begin
          if (walk_go) begin
            front_state_q <= FrontEmpty;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (vec_valid_i && vec_ready_o) begin
      front_vec_q <= vec_i;
      front_bank_q <= vec_bank_i;
      front_radius_q <= vec_radius_i;
    end
    if ((front_state_q == FrontWait) && ctx_rsp_valid_i) begin
      front_grp_q <= ctx_rsp_i.grp;
    end
  end

  // VECTOR PARAMETERS
  // Bit counts by depth and layer offsets in the record, from the job's
  // QAM orders and the layer order.
  logic [LayerW-1:0] front_layers;
  pra_qam_e [MaxLayers-1:0] front_qam;
  logic [MaxLayers-1:0][3:0] front_bits;
  logic [MaxLayers-1:0][BitCntW-1:0] front_offset;
  logic [MaxLayers-1:0][BitCntW-1:0] layer_offset;
  logic [BitCntW-1:0] front_n_bits;
  logic [Slots-1:0] front_slot_valid;

  always_comb begin
    logic [BitCntW-1:0] running;
    front_layers = front_vec_q.n_layers;
    running = '0;
    for (int j = 0; j < int'(MaxLayers); j++) begin
      layer_offset[j] = running;
      if (j < int'(front_layers)) begin
        running = running + BitCntW'(qam_bits(front_grp_q.job.qam[j]));
      end
    end
    front_n_bits = running;
    for (int t = 0; t < int'(MaxLayers); t++) begin
      front_qam[t] = front_grp_q.job.qam[front_grp_q.perm[t]];
      front_bits[t] = (t < int'(front_layers)) ? 4'(qam_bits(front_qam[t])) : '0;
      front_offset[t] = layer_offset[front_grp_q.perm[t]];
      for (int b = 0; b < 8; b++) begin
        front_slot_valid[8*t+b] = (b < int'(front_bits[t]));
      end
    end
  end

  // Two parameter sets, one per vector between walk start and record
  logic wr_set_q;
  logic [1:0] set_free_q;
  logic [1:0][LayerW-1:0] set_layers_q;
  pra_qam_e [1:0][MaxLayers-1:0] set_qam_q;
  logic [1:0][MaxLayers-1:0][MetricW-1:0] set_bias_q;
  logic [1:0][Slots-1:0] set_slot_valid_q;
  pra_fill_e [1:0] set_fill_q;
  logic [1:0][MetricW-1:0] set_radius_q;
  pra_scale_t [1:0] set_scale_q;
  logic [1:0][MaxLayers-1:0][BitCntW-1:0] set_offset_q;
  logic [1:0][MaxLayers-1:0][3:0] set_bits_q;
  logic [1:0][BitCntW-1:0] set_n_bits_q;
  logic [1:0][RobIdxW-1:0] set_tag_q;
  logic [1:0][SeqW-1:0] set_seq_q;
  logic [1:0][ReIdxW-1:0] set_re_q;
  logic [1:0] set_last_q;
  logic [1:0][SlotW-1:0] set_slot_q;

  logic rec_set;

  always_ff @(posedge clk_i) begin
    if (walk_go) begin
      set_layers_q[wr_set_q] <= front_layers;
      set_qam_q[wr_set_q] <= front_qam;
      set_bias_q[wr_set_q] <= front_grp_q.bias;
      set_slot_valid_q[wr_set_q] <= front_slot_valid;
      set_fill_q[wr_set_q] <= front_grp_q.job.fill;
      set_radius_q[wr_set_q] <= front_radius_q;
      set_scale_q[wr_set_q] <= front_grp_q.llr_scale;
      set_offset_q[wr_set_q] <= front_offset;
      set_bits_q[wr_set_q] <= front_bits;
      set_n_bits_q[wr_set_q] <= front_n_bits;
      set_tag_q[wr_set_q] <= front_vec_q.tag;
      set_seq_q[wr_set_q] <= front_vec_q.seq;
      set_re_q[wr_set_q] <= front_vec_q.re;
      set_last_q[wr_set_q] <= front_vec_q.last;
      set_slot_q[wr_set_q] <= front_vec_q.slot;
    end
  end

  // WALK START
  // A walk starts n_layers cycles (at least 2) after the previous walk's
  // last read at the earliest, or 2 * n_layers + 2 cycles in the worst mode,
  // which keeps its leaves out of the table until the table has read the
  // previous vector's last depth. Nothing stalls after that.
  logic walk_active;
  logic walk_empty;
  logic walk_last;
  logic [1:0][SorterIdxW-1:0] walk_lane_sorter;
  logic [1:0] walk_lane_valid;
  logic [SegIdxW-1:0] walk_seg;
  logic [AddrW-1:0] walk_index;
  logic walk_set_q;
  logic walk_bank_q;
  logic walk_first_q;
  logic [GapW-1:0] gap_q;
  logic all_readable;
  logic count_bank;
  logic [Sorters-1:0][Segments-1:0][CountW-1:0] count;

  always_comb begin
    all_readable = 1'b1;
    for (int b = 0; b < Sorters; b++) begin
      all_readable = all_readable && bank_readable_i[b][front_bank_q];
    end
  end

  assign walk_go = (front_state_q == FrontFull) && set_free_q[wr_set_q] && (gap_q == '0) &&
      !walk_active && all_readable;
  assign count_bank = walk_go ? front_bank_q : walk_bank_q;

  always_comb begin
    for (int b = 0; b < Sorters; b++) begin
      count[b] = seg_count_i[b][count_bank];
    end
  end

  pra_asort_walk #(
      .Cfg  (Cfg),
      .Lanes(2)
  ) u_walk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (walk_go),
      .k_i          (front_grp_q.job.k),
      .count_i      (count),
      .advance_i    (1'b1),
      .active_o     (walk_active),
      .empty_o      (walk_empty),
      .lane_sorter_o(walk_lane_sorter),
      .lane_valid_o (walk_lane_valid),
      .seg_o        (walk_seg),
      .index_o      (walk_index),
      .last_o       (walk_last)
  );

  // A start that finds no path still sends one empty closing beat, so the
  // vector gets a record and its bank and context are released.
  logic beat_valid;
  logic beat_first;
  logic beat_last;
  logic beat_set;
  logic beat_bank;
  logic [LayerW-1:0] beat_layers;
  pra_fill_e beat_fill;
  logic [GapW-1:0] gap_load;

  assign beat_valid = (|walk_lane_valid) || walk_empty;
  assign beat_first = walk_empty || walk_first_q;
  assign beat_last = walk_last || walk_empty;
  assign beat_set = walk_empty ? wr_set_q : walk_set_q;
  assign beat_bank = walk_empty ? front_bank_q : walk_bank_q;
  assign beat_layers = walk_empty ? front_layers : set_layers_q[walk_set_q];
  assign beat_fill = walk_empty ? front_grp_q.job.fill : set_fill_q[walk_set_q];

  always_comb begin
    if (beat_fill == FillWorst) begin
      gap_load = GapW'({beat_layers, 1'b0});
    end else if (beat_layers > LayerW'(2)) begin
      gap_load = GapW'(beat_layers - LayerW'(2));
    end else begin
      gap_load = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_set_q <= 1'b0;
      set_free_q <= '1;
      walk_set_q <= 1'b0;
      walk_bank_q <= 1'b0;
      walk_first_q <= 1'b0;
      gap_q <= '0;
    end else begin
      if (walk_go) begin
        wr_set_q <= !wr_set_q;
        walk_set_q <= wr_set_q;
        walk_bank_q <= front_bank_q;
        walk_first_q <= 1'b1;
      end else if (beat_valid) begin
        walk_first_q <= 1'b0;
      end

      if (beat_valid && beat_last) begin
        gap_q <= gap_load;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end

      for (int n = 0; n < 2; n++) begin
        if (walk_go && (wr_set_q == 1'(n))) begin
          set_free_q[n] <= 1'b0;
        end else if (rec_valid_o && (rec_set == 1'(n))) begin
          set_free_q[n] <= 1'b1;
        end
      end
    end
  end

  // READ REQUEST, DATA AND LEAF REGISTER
  logic req_valid_q;
  logic [1:0] req_lane_valid_q;
  logic [1:0][SorterIdxW-1:0] req_lane_sorter_q;
  logic req_first_q;
  logic req_last_q;
  logic req_set_q;
  logic req_bank_q;
  logic dat_valid_q;
  logic [1:0] dat_lane_valid_q;
  logic [1:0][SorterIdxW-1:0] dat_lane_sorter_q;
  logic dat_first_q;
  logic dat_last_q;
  logic dat_set_q;
  logic dat_bank_q;
  logic r_valid_q;
  logic [1:0] r_lane_valid_q;
  path_t [1:0] r_path_q;
  logic r_first_q;
  logic r_last_q;
  logic r_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      dat_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      release_valid_o <= 1'b0;
      release_bank_o <= 1'b0;
    end else begin
      req_valid_q <= beat_valid;
      dat_valid_q <= req_valid_q;
      r_valid_q <= dat_valid_q;
      release_valid_o <= dat_valid_q && dat_last_q;
      if (dat_valid_q && dat_last_q) begin
        release_bank_o <= dat_bank_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid) begin
      req_lane_valid_q <= walk_lane_valid;
      req_lane_sorter_q <= walk_lane_sorter;
      req_first_q <= beat_first;
      req_last_q <= beat_last;
      req_set_q <= beat_set;
      req_bank_q <= beat_bank;
      rd_seg_o <= walk_seg;
      rd_index_o <= walk_index;
    end
    if (req_valid_q) begin
      dat_lane_valid_q <= req_lane_valid_q;
      dat_lane_sorter_q <= req_lane_sorter_q;
      dat_first_q <= req_first_q;
      dat_last_q <= req_last_q;
      dat_set_q <= req_set_q;
      dat_bank_q <= req_bank_q;
    end
    if (dat_valid_q) begin
      r_lane_valid_q <= dat_lane_valid_q;
      r_first_q <= dat_first_q;
      r_last_q <= dat_last_q;
      r_set_q <= dat_set_q;
      for (int n = 0; n < 2; n++) begin
        r_path_q[n] <= rd_data_i[dat_lane_sorter_q[n]];
      end
    end
  end

  always_comb begin
    rd_req_o = '0;
    for (int n = 0; n < 2; n++) begin
      if (req_valid_q && req_lane_valid_q[n]) begin
        rd_req_o[req_lane_sorter_q[n]] = 1'b1;
      end
    end
  end

  assign rd_bank_o = req_bank_q;

  // LEAF STAGES B1 TO B3
  logic [1:0] leaf_valid;
  logic signed [1:0][GammaW-1:0] leaf_gamma;
  logic [1:0][BiasSumW-1:0] leaf_bias_sum;
  logic [1:0][Slots-1:0] leaf_bits;

  for (genvar n = 0; n < 2; n++) begin : gen_leaf
    pra_llr_leaf #(
        .path_t(path_t)
    ) u_leaf (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .valid_i   (r_valid_q && r_lane_valid_q[n]),
        .path_i    (r_path_q[n]),
        .n_layers_i(set_layers_q[r_set_q]),
        .qam_i     (set_qam_q[r_set_q]),
        .bias_i    (set_bias_q[r_set_q]),
        .valid_o   (leaf_valid[n]),
        .gamma_o   (leaf_gamma[n]),
        .bias_sum_o(leaf_bias_sum[n]),
        .bits_o    (leaf_bits[n])
    );
  end

  // Beat flags ride alongside the three leaf stages
  localparam int unsigned LeafStages = 3;
  logic [LeafStages-1:0] meta_valid_q;
  logic [LeafStages-1:0] meta_first_q;
  logic [LeafStages-1:0] meta_last_q;
  logic [LeafStages-1:0] meta_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= '0;
    end else begin
      meta_valid_q <= {meta_valid_q[LeafStages-2:0], r_valid_q};
    end
  end

  always_ff @(posedge clk_i) begin
    meta_first_q <= {meta_first_q[LeafStages-2:0], r_first_q};
    meta_last_q  <= {meta_last_q[LeafStages-2:0], r_last_q};
    meta_set_q   <= {meta_set_q[LeafStages-2:0], r_set_q};
  end

  // TABLE
  logic table_set;
  logic diff_valid;
  logic diff_set;
  logic [LayerIdxW-1:0] diff_depth;
  logic diff_last;
  logic [Lanes-1:0][DiffW-1:0] diff;
  logic [Lanes-1:0] best_bits;

  assign table_set = meta_set_q[LeafStages-1];

  pra_llr_table u_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .beat_valid_i   (meta_valid_q[LeafStages-1]),
      .beat_first_i   (meta_first_q[LeafStages-1]),
      .beat_last_i    (meta_last_q[LeafStages-1]),
      .beat_set_i     (table_set),
      .leaf_valid_i   (leaf_valid),
      .leaf_gamma_i   (leaf_gamma),
      .leaf_bias_sum_i(leaf_bias_sum),
      .leaf_bits_i    (leaf_bits),
      .slot_valid_i   (set_slot_valid_q[table_set]),
      .n_layers_i     (set_layers_q[table_set]),
      .fill_i         (set_fill_q[table_set]),
      .radius_i       (set_radius_q[table_set]),
      .out_valid_o    (diff_valid),
      .out_set_o      (diff_set),
      .out_depth_o    (diff_depth),
      .out_last_o     (diff_last),
      .diff_o         (diff),
      .best_bits_o    (best_bits)
  );

  // SCALE AND RECORD
  pra_llr_scale #(
      .rec_t(rec_t)
  ) u_scale (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .diff_valid_i(diff_valid),
      .diff_set_i  (diff_set),
      .diff_depth_i(diff_depth),
      .diff_last_i (diff_last),
      .diff_i      (diff),
      .best_bits_i (best_bits),
      .scale_i     (set_scale_q),
      .offset_i    (set_offset_q),
      .bits_i      (set_bits_q),
      .n_bits_i    (set_n_bits_q),
      .tag_i       (set_tag_q),
      .seq_i       (set_seq_q),
      .re_i        (set_re_q),
      .last_i      (set_last_q),
      .rec_valid_o (rec_valid_o),
      .rec_o       (rec_o),
      .rec_set_o   (rec_set)
  );

  assign ctx_release_valid_o = rec_valid_o;
  assign ctx_release_slot_o  = set_slot_q[rec_set];

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // Read order of a vector as {segment, entry, sorter}
  localparam int unsigned KeyW = SegIdxW + AddrW + SorterIdxW;
  logic [KeyW-1:0] last_key_q;
  logic key_valid_q;
  logic [1:0][KeyW-1:0] pick_key;
  logic order_ok;

  always_comb begin
    for (int n = 0; n < 2; n++) begin
      pick_key[n] = {walk_seg, walk_index, walk_lane_sorter[n]};
    end
    order_ok = 1'b1;
    if (walk_lane_valid[0] && key_valid_q && (pick_key[0] <= last_key_q)) begin
      order_ok = 1'b0;
    end
    if (walk_lane_valid[1] && (!walk_lane_valid[0] || (pick_key[1] <= pick_key[0]))) begin
      order_ok = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_valid_q <= 1'b0;
      last_key_q  <= '0;
    end else if (walk_go) begin
      key_valid_q <= 1'b0;
    end else if (walk_lane_valid[1]) begin
      key_valid_q <= 1'b1;
      last_key_q  <= pick_key[1];
    end else if (walk_lane_valid[0]) begin
      key_valid_q <= 1'b1;
      last_key_q  <= pick_key[0];
    end
  end

  read_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off) order_ok)
  else $error("pra_llr: leaf read out of order or twice");

  nonempty_a :
  assert property (@(posedge clk_i) disable iff (sva_off) !walk_empty)
  else $error("pra_llr: vector with no leaf");

  vec_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      vec_valid_i && !vec_ready_o |=> vec_valid_i &&
      $stable(
      {vec_i, vec_bank_i, vec_radius_i}
  ))
  else $error("pra_llr: vector changed while held");

  ctx_rsp_expected_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      ctx_rsp_valid_i |-> (front_state_q == FrontWait))
  else $error("pra_llr: context response without a request");

  no_ready_in_reset_a :
  assert property (@(posedge clk_i) !live_q |-> !vec_ready_o)
  else $error("pra_llr: ready in the first cycle after reset");
`endif

endmodule
