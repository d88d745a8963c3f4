// Per-bit metric table, fill and hypothesis differences of the LLR unit.
module pra_llr_table #(
    localparam int unsigned GammaW = 38,
    localparam int unsigned BiasSumW = 36,
    localparam int unsigned DiffW = GammaW + 1,
    localparam int unsigned Slots = pra_pkg::MaxBits
) (
    input logic clk_i,
    // Linted on its own, this module shows the assertion disable as a
    // synchronous use of the reset, which it is not in the design.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic beat_valid_i,  // leaf stage B3
    input logic beat_first_i,
    input logic beat_last_i,
    input logic beat_set_i,
    input logic [1:0] leaf_valid_i,
    input logic signed [1:0][GammaW-1:0] leaf_gamma_i,
    input logic [1:0][BiasSumW-1:0] leaf_bias_sum_i,
    input logic [1:0][Slots-1:0] leaf_bits_i,
    input logic [Slots-1:0] slot_valid_i,  // of the beat's vector
    input pra_pkg::pra_fill_e fill_i,
    input logic [pra_pkg::MetricW-1:0] radius_i,
    output logic out_valid_o,
    output logic out_set_o,
    output logic signed [Slots-1:0][DiffW-1:0] diff_o,
    output logic [Slots-1:0] best_bits_o
);

  import pra_pkg::*;

  localparam int unsigned Cells = 2 * Slots;
  localparam int unsigned F1Groups = 32;
  localparam int unsigned F1Span = Cells / F1Groups;
  localparam int unsigned F2Groups = 4;
  localparam int unsigned F2Span = F1Groups / F2Groups;

  // B4: LEAF ORDER
  logic t_valid_q;
  logic t_first_q;
  logic t_last_q;
  logic t_set_q;
  logic [1:0] t_leaf_valid_q;
  logic signed [GammaW-1:0] t_gamma_q[2];
  logic [1:0][BiasSumW-1:0] t_bias_sum_q;
  logic [1:0][Slots-1:0] t_bits_q;
  logic t_a_wins_q;  // leaf 0 is lower or equal, so it wins a tie
  logic [Slots-1:0] t_slot_valid_q;
  pra_fill_e t_fill_q;
  logic [MetricW-1:0] t_radius_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t_valid_q <= 1'b0;
    end else begin
      t_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      t_first_q <= beat_first_i;
      t_last_q <= beat_last_i;
      t_set_q <= beat_set_i;
      t_leaf_valid_q <= leaf_valid_i;
      for (int n = 0; n < 2; n++) begin
        t_gamma_q[n] <= $signed(leaf_gamma_i[n]);
      end
      t_bias_sum_q <= leaf_bias_sum_i;
      t_bits_q <= leaf_bits_i;
      t_a_wins_q <= leaf_valid_i[0] && (!leaf_valid_i[1] || ($signed(
          leaf_gamma_i[0]
      ) <= $signed(
          leaf_gamma_i[1]
      )));
      t_slot_valid_q <= slot_valid_i;
      t_fill_q <= fill_i;
      t_radius_q <= radius_i;
    end
  end

  // T: TABLE UPDATE
  // The first beat of a vector treats every entry as undefined, so the
  // table needs no clearing cycle between vectors.
  logic signed [GammaW-1:0] cell_q[2][Slots];  // [bit value][slot]
  logic [1:0][Slots-1:0] defined_q;
  logic signed [GammaW-1:0] best_gamma_q;
  logic [BiasSumW-1:0] best_bias_sum_q;
  logic [Slots-1:0] best_bits_q;
  logic best_defined_q;

  logic [1:0][Slots-1:0] cell_write;
  logic signed [GammaW-1:0] cell_next[2][Slots];
  logic best_write;
  logic best_pick;  // leaf index taken for the best

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < int'(Slots); i++) begin
        logic cand_a;
        logic cand_b;
        logic signed [GammaW-1:0] cand;
        logic held;
        cand_a = t_leaf_valid_q[0] && (t_bits_q[0][i] == 1'(v));
        cand_b = t_leaf_valid_q[1] && (t_bits_q[1][i] == 1'(v));
        cand = (cand_a && (!cand_b || t_a_wins_q)) ? t_gamma_q[0] : t_gamma_q[1];
        held = defined_q[v][i] && !t_first_q;
        cell_next[v][i] = cand;
        cell_write[v][i] = t_valid_q && (cand_a || cand_b) && (!held || (cand < cell_q[v][i]));
      end
    end
    best_pick = !(t_leaf_valid_q[0] && (!t_leaf_valid_q[1] || t_a_wins_q));
    best_write = t_valid_q && (|t_leaf_valid_q) &&
        (!(best_defined_q && !t_first_q) || (t_gamma_q[best_pick] < best_gamma_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      defined_q <= '0;
      best_defined_q <= 1'b0;
    end else if (t_valid_q) begin
      for (int v = 0; v < 2; v++) begin
        defined_q[v] <= (t_first_q ? '0 : defined_q[v]) | cell_write[v];
      end
      best_defined_q <= (best_defined_q && !t_first_q) || best_write;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < int'(Slots); i++) begin
        if (cell_write[v][i]) begin
          cell_q[v][i] <= cell_next[v][i];
        end
      end
    end
    if (best_write) begin
      best_gamma_q <= t_gamma_q[best_pick];
      best_bias_sum_q <= t_bias_sum_q[best_pick];
      best_bits_q <= t_bits_q[best_pick];
    end
  end

  logic table_last;
  assign table_last = t_valid_q && t_last_q;

  // FINISH PARAMETERS
  logic [Slots-1:0] fin_slot_valid_q;
  pra_fill_e fin_fill_q;
  logic [MetricW-1:0] fin_radius_q;
  logic fin_set_q;

  always_ff @(posedge clk_i) begin
    if (table_last) begin
      fin_slot_valid_q <= t_slot_valid_q;
      fin_fill_q <= t_fill_q;
      fin_radius_q <= t_radius_q;
      fin_set_q <= t_set_q;
    end
  end

  logic f1_valid_q;
  logic f2_valid_q;
  logic f3_valid_q;
  logic f4_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      f1_valid_q  <= 1'b0;
      f2_valid_q  <= 1'b0;
      f3_valid_q  <= 1'b0;
      f4_valid_q  <= 1'b0;
      out_valid_o <= 1'b0;
    end else begin
      f1_valid_q  <= table_last;
      f2_valid_q  <= f1_valid_q;
      f3_valid_q  <= f2_valid_q;
      f4_valid_q  <= f3_valid_q;
      out_valid_o <= f4_valid_q;
    end
  end

  // F1 TO F3: LARGEST DEFINED VALUE
  // Each reduction step keeps a defined flag, so an empty table gives an
  // undefined maximum.
  logic [Cells-1:0] cell_live;
  logic signed [GammaW-1:0] cell_flat[Cells];

  always_comb begin
    for (int v = 0; v < 2; v++) begin
      for (int i = 0; i < int'(Slots); i++) begin
        cell_live[v*Slots+i] = defined_q[v][i] && fin_slot_valid_q[i];
        cell_flat[v*Slots+i] = cell_q[v][i];
      end
    end
  end

  logic [F1Groups-1:0] f1_live_q;
  logic signed [GammaW-1:0] f1_max_q[F1Groups];
  logic [F2Groups-1:0] f2_live_q;
  logic signed [GammaW-1:0] f2_max_q[F2Groups];
  logic signed [GammaW-1:0] f3_fill_q;

  // Balanced pairwise reduction, one level per loop pass
  always_ff @(posedge clk_i) begin
    if (f1_valid_q) begin
      for (int g = 0; g < int'(F1Groups); g++) begin
        logic [F1Span-1:0] live;
        logic signed [GammaW-1:0] value[F1Span];
        for (int j = 0; j < int'(F1Span); j++) begin
          live[j]  = cell_live[g*F1Span+j];
          value[j] = cell_flat[g*F1Span+j];
        end
        for (int width = int'(F1Span) / 2; width >= 1; width = width / 2) begin
          for (int j = 0; j < width; j++) begin
            if (live[2*j+1] && (!live[2*j] || (value[2*j+1] > value[2*j]))) begin
              value[j] = value[2*j+1];
            end else begin
              value[j] = value[2*j];
            end
            live[j] = live[2*j] || live[2*j+1];
          end
        end
        f1_live_q[g] <= live[0];
        f1_max_q[g]  <= value[0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f2_valid_q) begin
      for (int g = 0; g < int'(F2Groups); g++) begin
        logic [F2Span-1:0] live;
        logic signed [GammaW-1:0] value[F2Span];
        for (int j = 0; j < int'(F2Span); j++) begin
          live[j]  = f1_live_q[g*F2Span+j];
          value[j] = f1_max_q[g*F2Span+j];
        end
        for (int width = int'(F2Span) / 2; width >= 1; width = width / 2) begin
          for (int j = 0; j < width; j++) begin
            if (live[2*j+1] && (!live[2*j] || (value[2*j+1] > value[2*j]))) begin
              value[j] = value[2*j+1];
            end else begin
              value[j] = value[2*j];
            end
            live[j] = live[2*j] || live[2*j+1];
          end
        end
        f2_live_q[g] <= live[0];
        f2_max_q[g]  <= value[0];
      end
    end
  end

  logic signed [GammaW-1:0] worst;
  logic signed [GammaW-1:0] clamp_fill;

  always_comb begin
    logic [F2Groups-1:0] live;
    logic signed [GammaW-1:0] value[F2Groups];
    for (int j = 0; j < int'(F2Groups); j++) begin
      live[j]  = f2_live_q[j];
      value[j] = f2_max_q[j];
    end
    for (int width = int'(F2Groups) / 2; width >= 1; width = width / 2) begin
      for (int j = 0; j < width; j++) begin
        if (live[2*j+1] && (!live[2*j] || (value[2*j+1] > value[2*j]))) begin
          value[j] = value[2*j+1];
        end else begin
          value[j] = value[2*j];
        end
        live[j] = live[2*j] || live[2*j+1];
      end
    end
    worst = live[0] ? value[0] : '0;
    clamp_fill = $signed(GammaW'(fin_radius_q)) -
        $signed(GammaW'(best_defined_q ? best_bias_sum_q : '0));
  end

  always_ff @(posedge clk_i) begin
    if (f3_valid_q) begin
      f3_fill_q <= (fin_fill_q == FillWorst) ? worst : clamp_fill;
    end
  end

  // F4: DIFFERENCES
  always_ff @(posedge clk_i) begin
    if (f4_valid_q) begin
      out_set_o <= fin_set_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f4_valid_q) begin
      for (int i = 0; i < int'(Slots); i++) begin
        logic signed [GammaW-1:0] one;
        logic signed [GammaW-1:0] zero;
        one  = defined_q[1][i] ? cell_q[1][i] : f3_fill_q;
        zero = defined_q[0][i] ? cell_q[0][i] : f3_fill_q;
        diff_o[i] <= fin_slot_valid_q[i] ? DiffW'(one) - DiffW'(zero) : '0;
      end
      best_bits_o <= best_bits_q;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // The walk spacing of the LLR unit keeps the next vector's beats out of
  // the table until the differences are taken.
  no_update_in_finish_a :
  assert property (@(posedge clk_i) disable iff (sva_off) (f1_valid_q || f2_valid_q || f3_valid_q) |-> !t_valid_q)
  else $error("pra_llr_table: table update during the finish of a vector");
`endif

endmodule
