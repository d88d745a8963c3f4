// Ordered fixed-point factorization of the Gram matrix with its inverse factor.
module pra_chol #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type gram_t = pra_pkg::pra_gram_t,
    parameter type fact_t = pra_pkg::pra_fact_t,
    parameter type event_t = pra_pkg::pra_event_t
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    input  logic   gram_valid_i,
    output logic   gram_ready_o,
    input  gram_t  gram_i,
    output logic   fact_valid_o,
    input  logic   fact_ready_i,
    output fact_t  fact_o,
    output event_t event_o
);

  import pra_pkg::*;

  localparam int unsigned Layers = Cfg.max_layers;
  localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned XW = 48;  // s17.30
  localparam int unsigned YW = 32;  // u2.30
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ScaleW = XW + YW + 1;
  localparam int unsigned ProdW = 2 * XW;
  localparam logic [XW-1:0] Floor = 48'd24576;  // about 2.29e-5 at 30 fraction bits

  typedef struct packed {
    logic signed [XW-1:0] im;
    logic signed [XW-1:0] re;
  } wide_t;

  typedef struct packed {
    logic            scalar;  // the noise root, not a pivot
    logic            slot;
    logic [IdxW-1:0] pivot;
    logic [XW-1:0]   value;   // floored pivot
  } root_tag_t;

  typedef enum logic [2:0] {
    ChIdle,
    ChSweep,
    ChTransfer,
    ChKeys,
    ChSelect,
    ChIssue,
    ChFactor,
    ChFinish
  } chol_state_e;

  localparam logic signed [XW:0] WideMax = {2'b00, {(XW - 1) {1'b1}}};
  localparam logic signed [XW:0] WideMin = {2'b11, {(XW - 1) {1'b0}}};

  function automatic logic signed [XW-1:0] sat_x(logic signed [XW:0] value);
    if (value > WideMax) return WideMax[XW-1:0];
    if (value < WideMin) return WideMin[XW-1:0];
    return value[XW-1:0];
  endfunction

  // scale(v) = rnd(v y, 16 + a), saturated to 48 bits
  function automatic logic signed [XW-1:0] round_scale(logic signed [ScaleW-1:0] product,
                                                       logic [ShiftW-1:0] shift);
    logic signed [ScaleW-1:0] rounded;
    rounded = (product + (ScaleW'(1) <<< (15 + shift))) >>> (16 + shift);
    if (rounded > ScaleW'(WideMax)) return WideMax[XW-1:0];
    if (rounded < ScaleW'(WideMin)) return WideMin[XW-1:0];
    return rounded[XW-1:0];
  endfunction

  // STATE
  chol_state_e state_q;
  logic alive_q;
  pra_job_t job_q;
  logic signed [ExpW-1:0] exp_q;
  logic [LayerW-1:0] layers_q;
  logic flag_q;
  logic load;
  logic transfer;
  logic pack;

  wide_t x_q[2][Layers][Layers];  // lower triangle, [slot][row][col]

  function automatic wide_t read_x(logic slot, int unsigned row, int unsigned col);
    wide_t value;
    if (row >= col) begin
      value = x_q[slot][row][col];
    end else begin
      value.re = x_q[slot][col][row].re;
      value.im = sat_x(-(XW + 1)'(x_q[slot][col][row].im));
    end
    return value;
  endfunction

  assign gram_ready_o = alive_q && (state_q == ChIdle);
  assign load = gram_valid_i && gram_ready_o;

  // LOADING
  // The second copy has the loading removed so that a singular channel
  // floors a pivot whatever N0 is.
  logic signed [  63:0] loading;
  logic signed [XW-1:0] loading_sat;

  always_comb begin
    int shift;
    shift = 2 - int'(gram_i.exp);
    if (shift > 0) begin
      loading = (64'(gram_i.job.n0) + (64'sd1 <<< (shift - 1))) >>> shift;
    end else begin
      loading = 64'(gram_i.job.n0) <<< (-shift);
    end
    loading_sat = (loading > 64'(WideMax)) ? WideMax[XW-1:0] : loading[XW-1:0];
    if (!gram_i.job.mmse) begin
      loading_sat = '0;
    end
  end

  // RECIPROCAL SQUARE ROOT
  logic root_valid;
  logic [XW-1:0] root_x;
  root_tag_t root_tag;
  logic root_out_valid;
  logic [YW-1:0] root_y;
  logic [ShiftW-1:0] root_shift;
  root_tag_t root_out_tag;

  pra_rsqrt #(
      .tag_t(root_tag_t)
  ) u_rsqrt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(root_valid),
      .x_i    (root_x),
      .tag_i  (root_tag),
      .valid_o(root_out_valid),
      .y_o    (root_y),
      .shift_o(root_shift),
      .tag_o  (root_out_tag)
  );

  // PIVOT ISSUE
  logic [IdxW:0] next_pivot_q[2];
  logic [1:0] diag_ready_q;
  logic [IdxW:0] pivots_done_q[2];
  logic [IdxW-1:0] select_q;
  logic [IdxW:0] depth_q;
  logic [1:0] issue_slot;
  logic [XW-1:0] pivot_raw;
  logic [XW-1:0] pivot;
  logic issue_pivot;
  logic issue_sel;
  logic [IdxW-1:0] issue_k;
  logic signed [Layers-1:0][XW-1:0] pv_q;  // pending diagonal of W in phase 2

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      issue_slot[slot] = (state_q == ChSweep) && (next_pivot_q[slot] < (IdxW + 1)'(layers_q))
          && diag_ready_q[slot];
    end
    issue_sel = !issue_slot[0];
    issue_k = issue_slot[0] ? next_pivot_q[0][IdxW-1:0] : next_pivot_q[1][IdxW-1:0];
    issue_pivot = (|issue_slot) || (state_q == ChIssue);
    if (state_q == ChIssue) begin
      issue_sel = 1'b0;
      issue_k   = select_q;
      pivot_raw = pv_q[select_q];
    end else begin
      pivot_raw = x_q[issue_sel][issue_k][issue_k].re;
    end
    pivot = ($signed(pivot_raw) < $signed(Floor)) ? Floor : pivot_raw;
    root_valid = issue_pivot || (load && (gram_i.job.n0 != '0));
    root_x = issue_pivot ? pivot : XW'(gram_i.job.n0);
    root_tag = '{scalar: !issue_pivot, slot: issue_sel, pivot: issue_k, value: pivot};
  end

  // HELD ROOTS
  logic [1:0] hold_valid_q;
  root_tag_t hold_tag_q[2];
  logic [YW-1:0] hold_y_q[2];
  logic [ShiftW-1:0] hold_shift_q[2];
  logic [1:0] u_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (root_out_valid && !root_out_tag.scalar && (root_out_tag.slot == 1'(slot))) begin
          hold_valid_q[slot] <= 1'b1;
        end else if (u_start[slot]) begin
          hold_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (root_out_valid && !root_out_tag.scalar) begin
      hold_tag_q[root_out_tag.slot] <= root_out_tag;
      hold_y_q[root_out_tag.slot] <= root_y;
      hold_shift_q[root_out_tag.slot] <= root_shift;
    end
  end

  // SCALE LANES
  // One op a cycle: U makes the pivot column u from X, C writes the swept
  // column from u. C goes first, so a U op waits a cycle behind it.
  logic c_pending_q;
  logic c_slot_q;
  logic [IdxW-1:0] c_pivot_q;
  logic [YW-1:0] c_y_q;
  logic [ShiftW-1:0] c_shift_q;
  logic [1:0] writes_clear;
  logic [Layers-1:0] row_mask_q[2];
  logic row_busy_q;
  logic row_slot_q;

  logic sca_valid_q;
  logic sca_column_q;  // C op
  logic sca_slot_q;
  logic sca_factor_q;  // phase 2
  logic [IdxW-1:0] sca_pivot_q;
  logic [YW-1:0] sca_y_q;
  logic [ShiftW-1:0] sca_shift_q;
  logic signed [ScaleW-1:0] sca_re_q[Layers];
  logic signed [ScaleW-1:0] sca_im_q[Layers];
  logic [2*YW-1:0] sca_square_q;
  logic [IdxW-1:0] sca_depth_q;

  wide_t u_q[2][Layers];

  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      writes_clear[slot] = (row_mask_q[slot] == '0) && !(row_busy_q && (row_slot_q == 1'(slot)))
          && !(sca_valid_q && (sca_slot_q == 1'(slot))) && !(c_pending_q && (c_slot_q == 1'(slot)));
    end
    u_start[0] = hold_valid_q[0] && writes_clear[0] && !c_pending_q;
    u_start[1] = hold_valid_q[1] && writes_clear[1] && !c_pending_q && !u_start[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sca_valid_q <= 1'b0;
    end else begin
      sca_valid_q <= c_pending_q || (|u_start);
    end
  end

  always_ff @(posedge clk_i) begin
    logic slot;
    logic [YW-1:0] y;
    logic [IdxW-1:0] pivot_index;
    logic [XW-1:0] pivot_value;
    slot = !u_start[0];
    pivot_index = hold_tag_q[slot].pivot;
    pivot_value = hold_tag_q[slot].value;
    y = hold_y_q[slot];
    sca_column_q <= c_pending_q;
    sca_factor_q <= (state_q != ChSweep);
    sca_depth_q  <= depth_q[IdxW-1:0];
    if (c_pending_q) begin
      sca_slot_q <= c_slot_q;
      sca_pivot_q <= c_pivot_q;
      sca_y_q <= c_y_q;
      sca_shift_q <= c_shift_q;
      for (int unsigned row = 0; row < Layers; row++) begin
        sca_re_q[row] <= u_q[c_slot_q][row].re * $signed({1'b0, c_y_q});
        sca_im_q[row] <= u_q[c_slot_q][row].im * $signed({1'b0, c_y_q});
      end
      sca_square_q <= c_y_q * c_y_q;
    end else begin
      sca_slot_q <= slot;
      sca_pivot_q <= pivot_index;
      sca_y_q <= y;
      sca_shift_q <= hold_shift_q[slot];
      for (int unsigned row = 0; row < Layers; row++) begin
        wide_t value;
        value = read_x(slot, row, int'(pivot_index));
        if (row == int'(pivot_index)) begin
          value.re = (state_q == ChSweep) ? '0 : pivot_value;
          value.im = '0;
        end
        sca_re_q[row] <= value.re * $signed({1'b0, y});
        sca_im_q[row] <= value.im * $signed({1'b0, y});
      end
    end
  end

  wide_t scaled[Layers];
  logic signed [XW-1:0] neg_square;

  always_comb begin
    logic [XW-1:0] square_rounded;  // 1 / pivot, below 2^46 because of the floor
    for (int unsigned row = 0; row < Layers; row++) begin
      scaled[row].re = round_scale(sca_re_q[row], sca_shift_q);
      scaled[row].im = round_scale(sca_im_q[row], sca_shift_q);
    end
    square_rounded = XW'((sca_square_q + (64'd1 << (1 + 2 * sca_shift_q))) >> (2 + 2 * sca_shift_q));
    neg_square = -$signed(XW'(square_rounded));
  end

  logic u_done;
  logic c_done;

  assign u_done = sca_valid_q && !sca_column_q;
  assign c_done = sca_valid_q && sca_column_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_pending_q <= 1'b0;
    end else begin
      c_pending_q <= u_done && !sca_factor_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_done) begin
      u_q[sca_slot_q] <= scaled;
      c_slot_q <= sca_slot_q;
      c_pivot_q <= sca_pivot_q;
      c_y_q <= sca_y_q;
      c_shift_q <= sca_shift_q;
    end
  end

  // PHASE 2 RESULTS
  logic [Layers-1:0] active_q;
  logic [Layers-1:0] depth_valid_q;
  logic [Layers-1:0][IdxW-1:0] perm_q;
  logic [Layers-1:0][YW-1:0] depth_y_q;
  logic [Layers-1:0][ShiftW-1:0] depth_shift_q;
  logic signed [Layers-1:0][Layers-1:0][1:0][XW-1:0] mlay_q;  // [layer][depth][im, re]
  logic factor_step;

  assign factor_step = u_done && sca_factor_q;

  always_ff @(posedge clk_i) begin
    if (factor_step) begin
      for (int unsigned row = 0; row < Layers; row++) begin
        mlay_q[row][sca_depth_q][0] <= scaled[row].re;
        mlay_q[row][sca_depth_q][1] <= scaled[row].im;
      end
      perm_q[sca_depth_q] <= sca_pivot_q;
      depth_y_q[sca_depth_q] <= sca_y_q;
      depth_shift_q[sca_depth_q] <= sca_shift_q;
    end
  end

  // ROW UPDATES
  // X(i, j) -= rnd(u_i conj(u_j), 30) for one row i a cycle, lanes j.
  logic row_pick;
  logic row_slot;
  logic [IdxW-1:0] row_index;
  logic [IdxW-1:0] row_pivot_q[2];
  logic [IdxW-1:0] row_row_q;
  logic [IdxW-1:0] row_k_q;
  logic signed [ProdW-1:0] rr_q[Layers];
  logic signed [ProdW-1:0] ii_q[Layers];
  logic signed [ProdW-1:0] ir_q[Layers];
  logic signed [ProdW-1:0] ri_q[Layers];

  always_comb begin
    logic [IdxW-1:0] next_row;
    row_slot  = (row_mask_q[0] == '0);
    row_pick  = (row_mask_q[row_slot] != '0);
    row_index = '0;
    for (int row = Layers - 1; row >= 0; row--) begin
      if (row_mask_q[row_slot][row]) begin
        row_index = IdxW'(row);
      end
    end
    // the next pivot row goes first so the next issue can start early
    next_row = row_pivot_q[row_slot] + 1'b1;
    if ((state_q == ChSweep) && row_mask_q[row_slot][next_row]) begin
      row_index = next_row;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_mask_q[0] <= '0;
      row_mask_q[1] <= '0;
      row_busy_q <= 1'b0;
    end else begin
      row_busy_q <= row_pick;
      if (row_pick) begin
        row_mask_q[row_slot][row_index] <= 1'b0;
      end
      if (u_done) begin
        for (int unsigned row = 0; row < Layers; row++) begin
          row_mask_q[sca_slot_q][row] <= (row < int'(layers_q)) && (row != int'(sca_pivot_q))
              && (!sca_factor_q || active_q[row]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_done) begin
      row_pivot_q[sca_slot_q] <= sca_pivot_q;
    end
    row_slot_q <= row_slot;
    row_row_q <= row_index;
    row_k_q <= row_pivot_q[row_slot];
    for (int unsigned col = 0; col < Layers; col++) begin
      rr_q[col] <= u_q[row_slot][row_index].re * u_q[row_slot][col].re;
      ii_q[col] <= u_q[row_slot][row_index].im * u_q[row_slot][col].im;
      ir_q[col] <= u_q[row_slot][row_index].im * u_q[row_slot][col].re;
      ri_q[col] <= u_q[row_slot][row_index].re * u_q[row_slot][col].im;
    end
  end

  function automatic logic signed [XW-1:0] update(logic signed [XW-1:0] value,
                                                  logic signed [ProdW-1:0] first,
                                                  logic signed [ProdW-1:0] second, logic subtract);
    logic signed [ProdW+1:0] sum;
    logic signed [ProdW+1:0] diff;
    sum = subtract ? ((ProdW + 2)'(first) - (ProdW + 2)'(second))
        : ((ProdW + 2)'(first) + (ProdW + 2)'(second));
    diff = (ProdW + 2)'(value) - ((sum + ((ProdW + 2)'(1) <<< 29)) >>> 30);
    if (diff > (ProdW + 2)'(WideMax)) return WideMax[XW-1:0];
    if (diff < (ProdW + 2)'(WideMin)) return WideMin[XW-1:0];
    return diff[XW-1:0];
  endfunction

  // KEYS AND SELECTION
  logic keys_ready;
  logic [IdxW-1:0] best;
  logic signed [Layers-1:0][XW-1:0] diag_now;
  logic signed [Layers-1:0][XW-1:0] u_re;
  logic signed [Layers-1:0][XW-1:0] u_im;

  always_comb begin
    for (int unsigned row = 0; row < Layers; row++) begin
      diag_now[row] = x_q[0][row][row].re;
      u_re[row] = u_q[0][row].re;
      u_im[row] = u_q[0][row].im;
    end
  end

  pra_chol_keys #(
      .Layers(Layers)
  ) u_keys (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .init_i    (state_q == ChKeys),
      .step_i    (factor_step),
      .diag_i    (diag_now),
      .u_re_i    (u_re),
      .u_im_i    (u_im),
      .qam_i     (job_q.qam[Layers-1:0]),
      .active_i  (active_q),
      .downlink_i(job_q.downlink),
      .depth_i   (depth_q[IdxW-1:0]),
      .ready_o   (keys_ready),
      .pivot_o   (pv_q),
      .best_o    (best)
  );

  // WORKING MATRIX
  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int unsigned row = 0; row < Layers; row++) begin
        for (int unsigned col = 0; col <= row; col++) begin
          for (int unsigned slot = 0; slot < 2; slot++) begin
            x_q[slot][row][col].re <= XW'(gram_i.g[col][row].re);
            x_q[slot][row][col].im <= -XW'(gram_i.g[col][row].im);
          end
        end
        if (row < int'(gram_i.job.n_layers)) begin
          x_q[1][row][row].re <= XW'(gram_i.g[row][row].re) - loading_sat;
        end
      end
    end else if (transfer) begin
      for (int unsigned row = 0; row < Layers; row++) begin
        for (int unsigned col = 0; col <= row; col++) begin
          x_q[0][row][col].re <= sat_x(-(XW + 1)'(x_q[0][row][col].re));
          x_q[0][row][col].im <= sat_x(-(XW + 1)'(x_q[0][row][col].im));
        end
      end
    end else begin
      // swept column of a C op
      if (c_done) begin
        for (int unsigned row = 0; row < Layers; row++) begin
          if (row > int'(sca_pivot_q)) begin
            x_q[sca_slot_q][row][sca_pivot_q] <= scaled[row];
          end else if (row < int'(sca_pivot_q)) begin
            x_q[sca_slot_q][sca_pivot_q][row].re <= scaled[row].re;
            x_q[sca_slot_q][sca_pivot_q][row].im <= sat_x(-(XW + 1)'(scaled[row].im));
          end else begin
            x_q[sca_slot_q][row][row].re <= neg_square;
            x_q[sca_slot_q][row][row].im <= '0;
          end
        end
      end
      // the pivot row and column leave W in phase 2
      if (factor_step) begin
        for (int unsigned row = 0; row < Layers; row++) begin
          if (row >= int'(sca_pivot_q)) begin
            x_q[0][row][sca_pivot_q] <= '0;
          end else begin
            x_q[0][sca_pivot_q][row] <= '0;
          end
        end
      end
      if (row_busy_q) begin
        for (int unsigned col = 0; col < Layers; col++) begin
          if ((col <= int'(row_row_q)) && (col != int'(row_k_q)) && (col < int'(layers_q))) begin
            x_q[row_slot_q][row_row_q][col].re <= update(
                x_q[row_slot_q][row_row_q][col].re, rr_q[col], ii_q[col], 1'b0
            );
            x_q[row_slot_q][row_row_q][col].im <= update(
                x_q[row_slot_q][row_row_q][col].im, ir_q[col], ri_q[col], 1'b1
            );
          end
        end
      end
    end
  end

  // SEQUENCER
  logic sweep_done;
  logic rows_idle;
  logic finish_ready;
  logic subst_done;
  logic scalars_done;

  assign rows_idle = (row_mask_q[0] == '0) && (row_mask_q[1] == '0) && !row_busy_q;
  assign sweep_done = (pivots_done_q[0] == (IdxW + 1)'(layers_q))
      && (pivots_done_q[1] == (IdxW + 1)'(layers_q)) && rows_idle && !c_pending_q;
  assign transfer = (state_q == ChTransfer);
  assign finish_ready = subst_done && scalars_done && rows_idle && !keys_ready
      && (!fact_valid_o || fact_ready_i);
  assign pack = (state_q == ChFinish) && finish_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ChIdle;
      alive_q <= 1'b0;
      next_pivot_q[0] <= '0;
      next_pivot_q[1] <= '0;
      pivots_done_q[0] <= '0;
      pivots_done_q[1] <= '0;
      diag_ready_q <= '0;
      depth_q <= '0;
      active_q <= '0;
      depth_valid_q <= '0;
      flag_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (issue_slot[slot] && (issue_sel == 1'(slot))) begin
          next_pivot_q[slot] <= next_pivot_q[slot] + 1'b1;
          diag_ready_q[slot] <= 1'b0;
        end else if (row_busy_q && (row_slot_q == 1'(slot)) && (row_row_q == row_k_q + 1'b1)) begin
          diag_ready_q[slot] <= 1'b1;
        end
        if (c_done && (sca_slot_q == 1'(slot))) begin
          pivots_done_q[slot] <= pivots_done_q[slot] + 1'b1;
        end
      end
      if (issue_pivot && ($signed(pivot_raw) < $signed(Floor))) begin
        flag_q <= 1'b1;
      end
      if (factor_step) begin
        active_q[sca_pivot_q] <= 1'b0;
        depth_valid_q[sca_depth_q] <= 1'b1;
        depth_q <= depth_q + 1'b1;
      end
      unique case (state_q)
        ChIdle: begin
          if (load) begin
            state_q <= ChSweep;
            next_pivot_q[0] <= '0;
            next_pivot_q[1] <= '0;
            pivots_done_q[0] <= '0;
            pivots_done_q[1] <= '0;
            diag_ready_q <= 2'b11;
            depth_q <= '0;
            depth_valid_q <= '0;
            flag_q <= 1'b0;
          end
        end
        ChSweep: begin
          if (sweep_done) begin
            state_q <= ChTransfer;
          end
        end
        ChTransfer: state_q <= ChKeys;
        ChKeys: begin
          state_q <= ChSelect;
          for (int unsigned row = 0; row < Layers; row++) begin
            active_q[row] <= (row < int'(layers_q));
          end
        end
        ChSelect: state_q <= ChIssue;
        ChIssue: state_q <= ChFactor;
        ChFactor: begin
          if (keys_ready) begin
            state_q <= (depth_q == (IdxW + 1)'(layers_q)) ? ChFinish : ChSelect;
          end
        end
        ChFinish: begin
          if (pack) begin
            state_q <= ChIdle;
          end
        end
        default: state_q <= ChIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      job_q <= gram_i.job;
      exp_q <= gram_i.exp;
      layers_q <= gram_i.job.n_layers;
    end
    if (state_q == ChSelect) begin
      select_q <= best;
    end
  end

  // SUBSTITUTION
  pra_cplx_l_t [Layers-1:0][Layers-1:0] l_rows;

  pra_chol_subst #(
      .Layers(Layers)
  ) u_subst (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (load),
      .n_layers_i   (layers_q),
      .depth_valid_i(depth_valid_q),
      .perm_i       (perm_q),
      .y_i          (depth_y_q),
      .shift_i      (depth_shift_q),
      .qam_i        (job_q.qam[Layers-1:0]),
      .mlay_i       (mlay_q),
      .done_o       (subst_done),
      .l_o          (l_rows)
  );

  // GROUP SCALARS
  logic [MetricW-1:0] n0_scaled;
  logic [MetricW-1:0] radius;
  logic [MetricW-1:0] seg_step;
  pra_scale_t llr_scale;

  pra_chol_scalars u_scalars (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (load),
      .alpha_i      (gram_i.job.alpha),
      .n_rx_i       (gram_i.job.n_rx),
      .n0_i         (gram_i.job.n0),
      .gain_i       (gram_i.job.gain),
      .segments_i   (gram_i.job.segments),
      .exp_i        (gram_i.exp),
      .rsqrt_valid_i(root_out_valid && root_out_tag.scalar),
      .rsqrt_y_i    (root_y),
      .rsqrt_shift_i(root_shift),
      .done_o       (scalars_done),
      .n0_scaled_o  (n0_scaled),
      .radius_o     (radius),
      .seg_step_o   (seg_step),
      .llr_scale_o  (llr_scale)
  );

  // OUTPUT
  fact_t fact_d;

  pra_chol_pack #(
      .Layers(Layers),
      .fact_t(fact_t)
  ) u_pack (
      .job_i           (job_q),
      .exp_i           (exp_q),
      .rank_deficient_i(flag_q),
      .perm_i          (perm_q),
      .mlay_i          (mlay_q),
      .l_i             (l_rows),
      .n0_scaled_i     (n0_scaled),
      .radius_i        (radius),
      .seg_step_i      (seg_step),
      .llr_scale_i     (llr_scale),
      .fact_o          (fact_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fact_valid_o <= 1'b0;
    end else if (pack) begin
      fact_valid_o <= 1'b1;
    end else if (fact_ready_i) begin
      fact_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack) begin
      fact_o <= fact_d;
    end
  end

  always_comb begin
    event_o = '0;
    event_o.rank_deficient = fact_valid_o && fact_ready_i && fact_o.grp.rank_deficient;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  fact_stable_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    fact_valid_o && !fact_ready_i |=> fact_valid_o && $stable(
      fact_o
  ))
  else $error("pra_chol: output changed while stalled");

  hold_free_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    root_out_valid && !root_out_tag.scalar |-> !hold_valid_q[root_out_tag.slot])
  else $error("pra_chol: a pivot root arrived while the previous one was held");

  one_root_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    issue_pivot |-> !(load && (gram_i.job.n0 != '0)))
  else $error("pra_chol: two roots issued in one cycle");

  row_order_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    u_done |-> (row_mask_q[sca_slot_q] == '0))
  else $error("pra_chol: new pivot column while rows of the last one were pending");
`endif

endmodule
