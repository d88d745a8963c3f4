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
  import pra_chol_pkg::cplx_t;
  import pra_chol_pkg::sat_x;
  import pra_chol_pkg::conj;

  localparam int unsigned Layers = Cfg.max_layers;
  localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned XW = 48;  // s17.30
  localparam int unsigned YW = 32;  // u2.30
  localparam int unsigned ShiftW = 5;
  localparam int unsigned CycleW = 10;
  localparam int unsigned StepW = IdxW + 2;

  // SCHEDULE
  // Every pivot step is a token that walks down a delay line, and each unit
  // acts at a fixed tap. Steps of one stream are Period cycles apart, the
  // second sweep copy runs CopyOffset cycles behind the first, and the unit
  // taps never meet for up to eight layers.
  localparam int unsigned Period = 18;
  localparam int unsigned CopyOffset = 9;
  localparam int unsigned TapSelect = 1;
  localparam int unsigned TapRowStart = 2;
  localparam int unsigned TapLastRow = Period - 1;
  localparam int unsigned TapFetch = 10;
  localparam int unsigned TapOperand = 11;
  localparam int unsigned TapRoot = 12;
  localparam int unsigned TapSubst = 13;
  localparam int unsigned TapLatch = 14;
  localparam int unsigned TapColumn = 15;
  localparam int unsigned TapConvert = 16;
  localparam int unsigned TapReorder = 17;
  localparam int unsigned TapPack = 18;
  localparam int unsigned Taps = TapColumn + Layers;
  localparam int unsigned ScalarCycle = 2;

  typedef struct packed {
    logic            valid;
    logic            copy;    // 1: the copy without loading
    logic            factor;  // phase 2
    logic            last;
    logic [IdxW-1:0] index;   // pivot of the sweep or depth of phase 2
  } token_t;

  typedef struct packed {
    logic              copy;
    logic              diag;
    logic              transfer;
    logic [IdxW-1:0]   row;
    logic [Layers-1:0] mask;
  } row_tag_t;

  typedef struct packed {
    logic            scalar;
    logic            copy;
    logic            transfer;
    logic [IdxW-1:0] pivot;
  } square_tag_t;

  // STATE
  typedef enum logic [1:0] {
    ChIdle,
    ChRun,
    ChWait
  } chol_state_e;

  chol_state_e state_q;
  logic alive_q;
  logic load;
  logic pack;
  pra_job_t job_q;
  logic signed [ExpW-1:0] exp_q;
  logic [LayerW-1:0] layers_q;
  logic [Layers-1:0] valid_layers;
  logic flag_q;
  logic signed [1:0][Layers-1:0][Layers-1:0][1:0][XW-1:0] x;  // [copy][row][col][im, re]

  assign gram_ready_o = alive_q && (state_q == ChIdle);
  assign load = gram_valid_i && gram_ready_o;

  always_comb begin
    for (int unsigned layer = 0; layer < Layers; layer++) begin
      valid_layers[layer] = layer < int'(layers_q);
    end
  end

  // TOKENS
  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] next_q[2];
  logic [StepW-1:0] step_q[2];
  logic [1:0] inject;
  token_t token;
  token_t tok_q[1:Taps];

  always_comb begin
    logic [StepW-1:0] sweep_steps;
    sweep_steps = StepW'(layers_q);
    inject[0] = (state_q == ChRun) && (cycle_q == next_q[0]) && (step_q[0] < 2 * sweep_steps);
    inject[1] = (state_q == ChRun) && (cycle_q == next_q[1]) && (step_q[1] < sweep_steps);
    token = '0;
    if (inject[0]) begin
      token.valid  = 1'b1;
      token.factor = step_q[0] >= sweep_steps;
      token.index  = token.factor ? IdxW'(step_q[0] - sweep_steps) : IdxW'(step_q[0]);
    end else if (inject[1]) begin
      token.valid = 1'b1;
      token.copy  = 1'b1;
      token.index = IdxW'(step_q[1]);
    end
    token.last = token.valid && ((IdxW + 1)'(token.index) == (IdxW + 1)'(layers_q - 1'b1));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tap = 1; tap <= Taps; tap++) begin
        tok_q[tap] <= '0;
      end
    end else begin
      tok_q[1] <= token;
      for (int unsigned tap = 2; tap <= Taps; tap++) begin
        tok_q[tap] <= tok_q[tap-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cycle_q   <= CycleW'(1);
      next_q[0] <= CycleW'(1);
      next_q[1] <= CycleW'(1 + CopyOffset);
      step_q[0] <= '0;
      step_q[1] <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (inject[0]) begin
        step_q[0] <= step_q[0] + 1'b1;
        next_q[0] <= next_q[0] + CycleW'(Period)
            + ((step_q[0] == StepW'(layers_q - 1'b1)) ? CycleW'(1) : CycleW'(0));
      end
      if (inject[1]) begin
        step_q[1] <= step_q[1] + 1'b1;
        next_q[1] <= next_q[1] + CycleW'(Period);
      end
    end
  end

  // PIVOTS AND ROOTS
  logic scalar_seed;
  logic scalar_select_q;
  logic signed [Layers-1:0][XW-1:0] diag;
  logic [Layers-1:0] active_q;
  logic [Layers-1:0] select;
  logic [IdxW-1:0] select_index;
  logic signed [XW-1:0] select_x;
  logic select_floored;
  logic [IdxW-1:0] pivot_q;
  logic signed [XW-1:0] pivot_value_q;
  logic [Layers-1:0][IdxW-1:0] perm_q;
  logic root_valid;
  logic [YW-1:0] root_y;
  logic [ShiftW-1:0] root_shift;
  logic root_scalar;

  assign scalar_seed = (state_q == ChRun) && (cycle_q == CycleW'(ScalarCycle)) && (job_q.n0 != '0);

  always_comb begin
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      diag[lane] = x[0][lane][lane][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scalar_select_q <= 1'b0;
    end else begin
      scalar_select_q <= scalar_seed;
    end
  end

  pra_chol_pivot #(
      .Layers(Layers)
  ) u_pivot (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .diag_i        (diag),
      .aux_i         (scalar_seed ? XW'(job_q.n0) : x[1][token.index][token.index][0]),
      .aux_raw_i     (scalar_seed),
      .qam_i         (job_q.qam[Layers-1:0]),
      .active_i      (active_q),
      .select_i      (tok_q[TapSelect].valid || scalar_select_q),
      .select_aux_i  (scalar_select_q || tok_q[TapSelect].copy),
      .select_best_i (tok_q[TapSelect].factor && !job_q.downlink),
      .select_index_i(tok_q[TapSelect].index),
      .scalar_i      (scalar_select_q),
      .select_o      (select),
      .index_o       (select_index),
      .pivot_o       (select_x),
      .floored_o     (select_floored),
      .root_valid_o  (root_valid),
      .root_y_o      (root_y),
      .root_shift_o  (root_shift),
      .root_scalar_o (root_scalar)
  );

  always_ff @(posedge clk_i) begin
    if (tok_q[TapSelect].valid && tok_q[TapSelect].factor) begin
      pivot_q <= select_index;
      pivot_value_q <= select_x;
      perm_q[tok_q[TapSelect].index] <= select_index;
    end
  end

  // SQUARE OF THE ROOT
  // -rnd(y^2, 2 + 2a) is the new pivot entry of the sweep, and the noise root
  // gets y^2 rounded at bit 30 for the LLR scale.
  logic [1:0] square_valid_q;
  square_tag_t square_tag_q[2];
  logic [ShiftW-1:0] square_shift_q[2];
  logic [2:0][31:0] square_part_q;
  logic [63:0] square_sum_q;
  logic signed [XW-1:0] neg_square;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= '0;
    end else begin
      square_valid_q <= {
        square_valid_q[0],
        (tok_q[TapRoot].valid && !tok_q[TapRoot].factor) || (root_valid && root_scalar)
      };
    end
  end

  always_ff @(posedge clk_i) begin
    square_part_q[0] <= root_y[15:0] * root_y[15:0];
    square_part_q[1] <= root_y[15:0] * root_y[31:16];
    square_part_q[2] <= root_y[31:16] * root_y[31:16];
    square_shift_q[0] <= root_shift;
    square_tag_q[0] <= '{
        scalar: root_valid && root_scalar,
        copy: tok_q[TapRoot].copy,
        transfer: tok_q[TapRoot].last && !tok_q[TapRoot].copy,
        pivot: tok_q[TapRoot].index
    };
    square_sum_q <= 64'(square_part_q[0]) + (64'(square_part_q[1]) << 17)
        + (64'(square_part_q[2]) << 32)
        + (square_tag_q[0].scalar ? 64'd536870912 : (64'd1 << (1 + 2 * square_shift_q[0])));
    square_shift_q[1] <= square_shift_q[0];
    square_tag_q[1] <= square_tag_q[0];
  end

  assign neg_square = -$signed(XW'(square_sum_q >> (2 + 2 * square_shift_q[1])));

  // COLUMNS
  logic signed [Layers-1:0][1:0][XW-1:0] u;
  logic signed [Layers-1:0][Layers-1:0][1:0][XW-1:0] mlay;  // [layer][depth][im, re]
  logic swept_valid_q;
  logic swept_copy_q;
  logic swept_transfer_q;
  logic [IdxW-1:0] swept_pivot_q;
  logic signed [Layers-1:0][1:0][XW-1:0] swept_q;
  logic signed [Layers-1:0][1:0][XW-1:0] subst_v;
  logic subst_write;
  logic [IdxW-1:0] subst_row;
  logic [Layers-1:0] subst_mask;
  logic signed [Layers-1:0][1:0][XW-1:0] subst_value;

  pra_chol_column #(
      .Layers(Layers)
  ) u_column (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fetch_i(tok_q[TapFetch]),
      .operand_i({
        tok_q[TapOperand].valid,
        tok_q[TapOperand].factor,
        tok_q[TapOperand].last,
        tok_q[TapOperand].index
      }),
      .prepare_i({
        tok_q[TapSubst-1].valid,
        tok_q[TapSubst-1].factor,
        tok_q[TapSubst-1].last,
        tok_q[TapSubst-1].index
      }),
      .root_i(tok_q[TapRoot]),
      .subst_i({
        tok_q[TapSubst].valid, tok_q[TapSubst].factor, tok_q[TapSubst].last, tok_q[TapSubst].index
      }),
      .column_i(tok_q[TapColumn]),
      .x_i(x),
      .layers_i(valid_layers),
      .active_i(active_q),
      .pivot_i(pivot_q),
      .pivot_value_i(pivot_value_q),
      .subst_v_i(subst_v),
      .root_y_i(root_y),
      .root_shift_i(root_shift),
      .u_o(u),
      .mlay_o(mlay),
      .swept_valid_o(swept_valid_q),
      .swept_copy_o(swept_copy_q),
      .swept_transfer_o(swept_transfer_q),
      .swept_pivot_o(swept_pivot_q),
      .swept_o(swept_q),
      .subst_write_o(subst_write),
      .subst_row_o(subst_row),
      .subst_mask_o(subst_mask),
      .subst_value_o(subst_value)
  );

  // ROW UPDATES
  // The tap after the pivot column updates every diagonal, and the next
  // taps take one row each. The step's pivot and active set are latched
  // because the next phase 2 pivot is chosen before the last rows issue.
  logic step_copy_q;
  logic step_transfer_q;
  logic [IdxW-1:0] step_pivot_q;
  logic [Layers-1:0] step_active_q;
  cplx_t row_a_q;
  logic signed [XW:0] row_a_sum_q;  // re + im
  logic signed [Layers-1:0][XW:0] u_diff_q;  // re - im, a cycle behind u
  logic row_valid;
  logic signed [Layers-1:0][1:0][XW-1:0] row_a;
  logic signed [Layers-1:0][1:0][XW-1:0] row_b;
  logic signed [Layers-1:0][1:0][XW-1:0] row_x;
  logic signed [Layers-1:0][XW:0] row_a_sum;
  row_tag_t row_tag;
  logic row_out_valid;
  logic signed [Layers-1:0][1:0][XW-1:0] row_out;
  row_tag_t row_out_tag;

  always_ff @(posedge clk_i) begin
    if (tok_q[TapLatch].valid) begin
      step_copy_q <= tok_q[TapLatch].copy;
      step_transfer_q <= tok_q[TapLatch].last && !tok_q[TapLatch].copy && !tok_q[TapLatch].factor;
      step_pivot_q <= tok_q[TapLatch].factor ? pivot_q : tok_q[TapLatch].index;
      step_active_q <= tok_q[TapLatch].factor ? active_q : valid_layers;
    end
    for (int unsigned row = 1; row < Layers; row++) begin
      if (tok_q[TapLatch+row].valid) begin
        row_a_q <= u[row];
        row_a_sum_q <= (XW + 1)'($signed(u[row][0])) + (XW + 1)'($signed(u[row][1]));
      end
    end
  end

  // The diagonal tap needs no sums, and u holds for the rows that follow it.
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      u_diff_q[lane] <= (XW + 1)'($signed(u[lane][0])) - (XW + 1)'($signed(u[lane][1]));
    end
  end

  always_comb begin
    row_valid = 1'b0;
    row_tag = '0;
    row_tag.copy = step_copy_q;
    row_tag.transfer = step_transfer_q;
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      row_a[lane] = row_a_q;
      row_a_sum[lane] = row_a_sum_q;
      row_b[lane] = u[lane];
      row_x[lane] = '0;
    end
    if (tok_q[TapColumn].valid && !(tok_q[TapColumn].factor && tok_q[TapColumn].last)) begin
      row_valid = 1'b1;
      row_tag.diag = 1'b1;
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        row_a[lane] = u[lane];
        row_x[lane] = x[step_copy_q][lane][lane];
        row_tag.mask[lane] = step_active_q[lane] && (lane != int'(step_pivot_q));
      end
    end
    for (int unsigned row = 1; row < Layers; row++) begin
      if (tok_q[TapColumn+row].valid && !(tok_q[TapColumn+row].factor && tok_q[TapColumn+row].last)) begin
        row_valid = 1'b1;
        row_tag.diag = 1'b0;
        row_tag.row = IdxW'(row);
        for (int unsigned lane = 0; lane < Layers; lane++) begin
          row_x[lane] = x[step_copy_q][row][lane];
          row_tag.mask[lane] = (lane < row) && step_active_q[lane] && step_active_q[row]
              && (lane != int'(step_pivot_q)) && (row != int'(step_pivot_q));
        end
      end
    end
  end

  pra_chol_rows #(
      .Lanes(Layers),
      .tag_t(row_tag_t)
  ) u_rows (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (row_valid),
      .a_i     (row_a),
      .b_i     (row_b),
      .a_sum_i (row_a_sum),
      .b_diff_i(u_diff_q),
      .square_i(row_tag.diag),
      .x_i     (row_x),
      .tag_i   (row_tag),
      .valid_o (row_out_valid),
      .x_o     (row_out),
      .tag_o   (row_out_tag)
  );

  // WORKING MATRIX
  pra_chol_matrix #(
      .Layers(Layers)
  ) u_matrix (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .load_i           (load),
      .g_i              (gram_i.g),
      .layers_i         (valid_layers),
      .n0_i             (job_q.n0),
      .exp_i            (exp_q),
      .mmse_i           (job_q.mmse || job_q.downlink),
      .square_valid_i   (square_valid_q[1] && !square_tag_q[1].scalar),
      .square_copy_i    (square_tag_q[1].copy),
      .square_transfer_i(square_tag_q[1].transfer),
      .square_pivot_i   (square_tag_q[1].pivot),
      .square_i         (neg_square),
      .swept_valid_i    (swept_valid_q),
      .swept_copy_i     (swept_copy_q),
      .swept_transfer_i (swept_transfer_q),
      .swept_pivot_i    (swept_pivot_q),
      .swept_i          (swept_q),
      .row_valid_i      (row_out_valid),
      .row_copy_i       (row_out_tag.copy),
      .row_transfer_i   (row_out_tag.transfer),
      .row_diag_i       (row_out_tag.diag),
      .row_index_i      (row_out_tag.row),
      .row_mask_i       (row_out_tag.mask),
      .row_i            (row_out),
      .x_o              (x)
  );

  // SUBSTITUTION
  // A row starts its terms two cycles after its pivot is chosen. The last
  // row starts at its own step, because its layer is known a step earlier
  // and its terms must be done before the operand tap. The start, row and
  // layer are registered a cycle ahead for the substitution alone, because
  // its layer select fans out to every term operand and pivot_q already
  // drives a wide load here. The last step is injected exactly Period
  // cycles after the step before it, so its start is taken from that token.
  logic row_start_q;
  logic [IdxW-1:0] row_q;
  logic [IdxW-1:0] row_layer_q;
  logic last_row;
  logic next_row;
  logic [IdxW-1:0] remaining;
  pra_cplx_l_t [Layers-1:0][Layers-1:0] l_rows;

  always_comb begin
    remaining = '0;
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      if (active_q[lane]) begin
        remaining |= IdxW'(lane);
      end
    end
    last_row = tok_q[TapLastRow].valid && tok_q[TapLastRow].factor
        && ((IdxW + 1)'(tok_q[TapLastRow].index) + (IdxW + 1)'(2) == (IdxW + 1)'(layers_q));
    next_row = tok_q[TapRowStart-1].valid && tok_q[TapRowStart-1].factor
        && !tok_q[TapRowStart-1].last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_start_q <= 1'b0;
    end else begin
      row_start_q <= last_row || next_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_row) begin
      row_q <= tok_q[TapLastRow].index + 1'b1;
      row_layer_q <= remaining;
    end else begin
      row_q <= tok_q[TapRowStart-1].index;
      row_layer_q <= select_index;
    end
  end

  pra_chol_subst #(
      .Layers(Layers)
  ) u_subst (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(load),
      .row_start_i(row_start_q),
      .row_i(row_q),
      .row_layer_i(row_layer_q),
      .mlay_i(mlay),
      .v_o(subst_v),
      .diag_valid_i(tok_q[TapRoot].valid && tok_q[TapRoot].factor),
      .diag_row_i(tok_q[TapRoot].index),
      .y_i(root_y),
      .shift_i(root_shift),
      .lp_write_i(subst_write),
      .lp_row_i(subst_row),
      .lp_mask_i(subst_mask),
      .lp_value_i(subst_value),
      .conv_valid_i((tok_q[TapConvert].valid && tok_q[TapConvert].factor && !tok_q[TapConvert].last)
                    || (tok_q[TapColumn].valid && tok_q[TapColumn].factor && tok_q[TapColumn].last)),
      .conv_row_i  ((tok_q[TapColumn].valid && tok_q[TapColumn].factor && tok_q[TapColumn].last)
                    ? tok_q[TapColumn].index : tok_q[TapConvert].index),
      .perm_i(perm_q),
      .qam_i(job_q.qam[Layers-1:0]),
      .l_o(l_rows)
  );

  // GROUP SCALARS
  logic scalars_done;
  logic [MetricW-1:0] n0_scaled;
  logic [MetricW-1:0] radius;
  logic [MetricW-1:0] seg_step;
  logic [Layers-1:0][MetricW-1:0] bias;
  pra_scale_t llr_scale;

  pra_chol_scalars #(
      .Layers(Layers)
  ) u_scalars (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (load),
      .alpha_i       (gram_i.job.alpha),
      .n_rx_i        (gram_i.job.n_rx),
      .n0_i          (gram_i.job.n0),
      .gain_i        (gram_i.job.gain),
      .segments_i    (gram_i.job.segments),
      .exp_i         (gram_i.exp),
      .qam_i         (gram_i.job.qam[Layers-1:0]),
      .square_valid_i(square_valid_q[1] && square_tag_q[1].scalar),
      .square_i      (square_sum_q),
      .shift_i       (square_shift_q[1]),
      .done_o        (scalars_done),
      .n0_scaled_o   (n0_scaled),
      .radius_o      (radius),
      .seg_step_o    (seg_step),
      .bias_o        (bias),
      .llr_scale_o   (llr_scale)
  );

  // SEQUENCER
  logic finish;

  assign finish  = ((state_q == ChRun) && tok_q[TapPack].valid && tok_q[TapPack].factor && tok_q[TapPack].last)
      || (state_q == ChWait);
  assign pack = finish && (!fact_valid_o || fact_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ChIdle;
      alive_q  <= 1'b0;
      active_q <= '0;
      flag_q   <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (tok_q[TapSelect].valid && select_floored) begin
        flag_q <= 1'b1;
      end
      if (tok_q[TapSelect].valid && tok_q[TapSelect].factor) begin
        active_q <= active_q & ~select;
      end
      unique case (state_q)
        ChIdle: begin
          if (load) begin
            state_q <= ChRun;
            flag_q  <= 1'b0;
            for (int unsigned layer = 0; layer < Layers; layer++) begin
              active_q[layer] <= layer < int'(gram_i.job.n_layers);
            end
          end
        end
        ChRun: begin
          if (pack) begin
            state_q <= ChIdle;
          end else if (finish) begin
            state_q <= ChWait;
          end
        end
        ChWait: begin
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
  end

  // OUTPUT
  // Row t of M in depth order is the row of its pivot layer once column t is
  // written, and later columns of that layer stay zero. It is rounded to the
  // output format as it is copied.
  localparam logic signed [XW:0] MMax = {{(XW - MW + 2) {1'b0}}, {(MW - 1) {1'b1}}};
  localparam logic signed [XW:0] MMin = {{(XW - MW + 2) {1'b1}}, {(MW - 1) {1'b0}}};

  function automatic logic signed [MW-1:0] m_out(logic signed [XW-1:0] value);
    logic signed [XW:0] rounded;
    rounded = ((XW + 1)'(value) + (XW + 1)'(64)) >>> 7;
    if (rounded > MMax) return MMax[MW-1:0];
    if (rounded < MMin) return MMin[MW-1:0];
    return rounded[MW-1:0];
  endfunction

  pra_cplx_m_t [Layers-1:0][Layers-1:0] mdep_q;  // [depth][depth]
  fact_t fact_d;

  always_ff @(posedge clk_i) begin
    if (tok_q[TapReorder].valid && tok_q[TapReorder].factor) begin
      for (int unsigned col = 0; col < Layers; col++) begin
        if (col <= int'(tok_q[TapReorder].index)) begin
          mdep_q[tok_q[TapReorder].index][col].re <= m_out(mlay[pivot_q][col][0]);
          mdep_q[tok_q[TapReorder].index][col].im <= m_out(mlay[pivot_q][col][1]);
        end else begin
          mdep_q[tok_q[TapReorder].index][col] <= '0;
        end
      end
    end
  end

  pra_chol_pack #(
      .Layers(Layers),
      .fact_t(fact_t)
  ) u_pack (
      .job_i           (job_q),
      .exp_i           (exp_q),
      .rank_deficient_i(flag_q),
      .perm_i          (perm_q),
      .m_i             (mdep_q),
      .l_i             (l_rows),
      .bias_i          (bias),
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
  logic unused_n0;
  assign in_reset  = !rst_ni;
  assign unused_n0 = ^n0_scaled;

  fact_stable_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    fact_valid_o && !fact_ready_i |=> fact_valid_o && $stable(
      fact_o
  ))
  else $error("pra_chol: output changed while stalled");

  one_stream_a :
  assert property (@(posedge clk_i) disable iff (in_reset) !(inject[0] && inject[1]))
  else $error("pra_chol: both streams injected a step in one cycle");

  root_aligned_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    tok_q[TapRoot].valid |-> root_valid && !root_scalar)
  else $error("pra_chol: pivot root missing at its tap");

  scale_free_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    tok_q[TapRoot].valid |-> !(tok_q[TapSubst].valid && tok_q[TapSubst].factor) && !(tok_q[TapColumn].valid
        && !tok_q[TapColumn].factor))
  else $error("pra_chol: two ops for the scale lanes in one cycle");

  row_copy_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    tok_q[TapRowStart].valid && tok_q[TapRowStart].factor && !tok_q[TapRowStart].last
        |-> row_start_q && (row_q == tok_q[TapRowStart].index) && (row_layer_q == pivot_q))
  else $error("pra_chol: substitution row start differs from the pivot");

  last_row_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
    token.valid && token.factor && token.last && (token.index != '0)
        |-> row_start_q && (row_q == token.index) && (row_layer_q == remaining))
  else $error("pra_chol: last substitution row does not start with its step");

  scalars_ready_a :
  assert property (@(posedge clk_i) disable iff (in_reset) finish |-> scalars_done)
  else $error("pra_chol: group scalars late");
`endif

endmodule
