// Per-bit metric table, fill and hypothesis differences of the LLR unit.
module pra_llr_table #(
    localparam int unsigned GammaW = 38,
    localparam int unsigned BiasSumW = 36,
    localparam int unsigned DiffW = GammaW + 1,
    localparam int unsigned Slots = pra_pkg::MaxBits,
    localparam int unsigned Lanes = 8  // slots of one depth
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
    input logic [pra_pkg::LayerW-1:0] n_layers_i,
    input pra_pkg::pra_fill_e fill_i,
    input logic [pra_pkg::MetricW-1:0] radius_i,
    output logic out_valid_o,  // one depth a cycle
    output logic out_set_o,
    output logic [pra_pkg::LayerIdxW-1:0] out_depth_o,
    output logic out_last_o,
    output logic signed [Lanes-1:0][DiffW-1:0] diff_o,
    output logic [Lanes-1:0] best_bits_o
);

  import pra_pkg::*;

  typedef struct packed {
    logic live;
    logic signed [GammaW-1:0] value;
  } entry_t;

  // An entry that is not live never wins, so an empty set stays not live.
  function automatic entry_t larger(entry_t a, entry_t b);
    if (b.live && (!a.live || (b.value > a.value))) begin
      return b;
    end
    return a;
  endfunction

  // B4: LEAF ORDER
  logic t_valid_q;
  logic t_first_q;
  logic t_last_q;
  logic t_set_q;
  logic [1:0] t_leaf_valid_q;
  logic signed [GammaW-1:0] t_gamma_q[2];
  logic signed [GammaW-1:0] t_clamp_q[2];  // radius less the leaf's bias term
  logic [1:0][Slots-1:0] t_bits_q;
  logic t_a_wins_q;  // leaf 0 is lower or equal, so it wins a tie
  logic [Slots-1:0] t_slot_valid_q;
  pra_fill_e t_fill_q;
  logic [MetricW-1:0] t_radius_q;
  logic [LayerW-1:0] t_layers_q;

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
      for (int n = 0; n < 2; n++) begin
        t_clamp_q[n] <= $signed(GammaW'(radius_i)) - $signed(GammaW'(leaf_bias_sum_i[n]));
      end
      t_bits_q <= leaf_bits_i;
      t_a_wins_q <= leaf_valid_i[0] && (!leaf_valid_i[1] || ($signed(
          leaf_gamma_i[0]
      ) <= $signed(
          leaf_gamma_i[1]
      )));
      t_slot_valid_q <= slot_valid_i;
      t_fill_q <= fill_i;
      t_radius_q <= radius_i;
      t_layers_q <= n_layers_i;
    end
  end

  // T: TABLE UPDATE
  // The first beat of a vector treats every entry as undefined, so the
  // table needs no clearing cycle between vectors.
  logic signed [GammaW-1:0] cell_q[2][Slots];  // [bit value][slot]
  logic [1:0][Slots-1:0] defined_q;
  logic signed [GammaW-1:0] best_gamma_q;
  logic signed [GammaW-1:0] best_clamp_q;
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
      best_clamp_q <= t_clamp_q[best_pick];
      best_bits_q  <= t_bits_q[best_pick];
    end
  end

  logic table_last;
  assign table_last = t_valid_q && t_last_q;

  // FINISH PARAMETERS
  logic [Slots-1:0] fin_slot_valid_q;
  pra_fill_e fin_fill_q;
  logic [MetricW-1:0] fin_radius_q;
  logic [LayerIdxW-1:0] fin_last_depth_q;
  logic fin_set_q;

  always_ff @(posedge clk_i) begin
    if (table_last) begin
      fin_slot_valid_q <= t_slot_valid_q;
      fin_fill_q <= t_fill_q;
      fin_radius_q <= t_radius_q;
      fin_last_depth_q <= LayerIdxW'(t_layers_q - 1'b1);
      fin_set_q <= t_set_q;
    end
  end

  // FINISH SEQUENCE
  // The table is read one depth a cycle, for the largest value (pass M, in
  // the worst mode only) and then for the differences (pass D). Both passes
  // share one read.
  logic m_valid_q;
  logic [LayerIdxW-1:0] m_depth_q;
  logic m1_valid_q;
  logic m1_first_q;
  logic m1_last_q;
  logic m2_valid_q;
  logic m2_first_q;
  logic m2_last_q;
  logic d_valid_q;
  logic [LayerIdxW-1:0] d_depth_q;
  logic m_last;
  logic d_last;

  assign m_last = (m_depth_q == fin_last_depth_q);
  assign d_last = (d_depth_q == fin_last_depth_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q   <= 1'b0;
      m_depth_q   <= '0;
      m1_valid_q  <= 1'b0;
      m2_valid_q  <= 1'b0;
      d_valid_q   <= 1'b0;
      d_depth_q   <= '0;
      out_valid_o <= 1'b0;
    end else begin
      if (table_last && (t_fill_q == FillWorst)) begin
        m_valid_q <= 1'b1;
        m_depth_q <= '0;
      end else if (m_valid_q) begin
        m_valid_q <= !m_last;
        m_depth_q <= m_depth_q + 1'b1;
      end

      m1_valid_q <= m_valid_q;
      m2_valid_q <= m1_valid_q;

      if ((table_last && (t_fill_q != FillWorst)) || (m2_valid_q && m2_last_q)) begin
        d_valid_q <= 1'b1;
        d_depth_q <= '0;
      end else if (d_valid_q) begin
        d_valid_q <= !d_last;
        d_depth_q <= d_depth_q + 1'b1;
      end

      out_valid_o <= d_valid_q;
    end
  end

  // TABLE READ
  logic [LayerIdxW-1:0] read_depth;
  logic signed [GammaW-1:0] read_cell[2][Lanes];
  logic [1:0][Lanes-1:0] read_defined;
  logic [Lanes-1:0] read_slot_valid;
  logic [Lanes-1:0] read_best_bits;

  assign read_depth = d_valid_q ? d_depth_q : m_depth_q;

  always_comb begin
    for (int j = 0; j < int'(Lanes); j++) begin
      for (int v = 0; v < 2; v++) begin
        read_cell[v][j] = cell_q[v][Lanes*read_depth+j];
        read_defined[v][j] = defined_q[v][Lanes*read_depth+j];
      end
      read_slot_valid[j] = fin_slot_valid_q[Lanes*read_depth+j];
      read_best_bits[j]  = best_bits_q[Lanes*read_depth+j];
    end
  end

  // PASS M: 16 TO 4
  entry_t m1_entry_q[4];

  always_ff @(posedge clk_i) begin
    if (m_valid_q) begin
      entry_t level1[8];
      for (int j = 0; j < int'(Lanes); j++) begin
        entry_t zero;
        entry_t one;
        zero.live  = read_defined[0][j] && read_slot_valid[j];
        zero.value = read_cell[0][j];
        one.live   = read_defined[1][j] && read_slot_valid[j];
        one.value  = read_cell[1][j];
        level1[j]  = larger(zero, one);
      end
      for (int j = 0; j < 4; j++) begin
        m1_entry_q[j] <= larger(level1[2*j], level1[2*j+1]);
      end
      m1_first_q <= (m_depth_q == '0);
      m1_last_q  <= m_last;
    end
  end

  // PASS M: 4 TO 1
  entry_t m2_entry_q;

  always_ff @(posedge clk_i) begin
    if (m1_valid_q) begin
      m2_entry_q <= larger(
          larger(m1_entry_q[0], m1_entry_q[1]), larger(m1_entry_q[2], m1_entry_q[3])
      );
      m2_first_q <= m1_first_q;
      m2_last_q <= m1_last_q;
    end
  end

  // PASS M: LARGEST SO FAR
  entry_t worst_q;

  always_ff @(posedge clk_i) begin
    if (m2_valid_q) begin
      worst_q <= m2_first_q ? m2_entry_q : larger(worst_q, m2_entry_q);
    end
  end

  // PASS D: DIFFERENCES
  logic signed [GammaW-1:0] fill;

  always_comb begin
    if (fin_fill_q == FillWorst) begin
      fill = worst_q.live ? worst_q.value : '0;
    end else begin
      fill = best_defined_q ? best_clamp_q : $signed(GammaW'(fin_radius_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      for (int j = 0; j < int'(Lanes); j++) begin
        logic signed [GammaW-1:0] one;
        logic signed [GammaW-1:0] zero;
        one  = read_defined[1][j] ? read_cell[1][j] : fill;
        zero = read_defined[0][j] ? read_cell[0][j] : fill;
        diff_o[j] <= read_slot_valid[j] ? DiffW'(one) - DiffW'(zero) : '0;
      end
      best_bits_o <= read_best_bits;
    end
  end

  // Reset so that the sideband is known before the first record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_set_o   <= 1'b0;
      out_depth_o <= '0;
      out_last_o  <= 1'b0;
    end else if (d_valid_q) begin
      out_set_o   <= fin_set_q;
      out_depth_o <= d_depth_q;
      out_last_o  <= d_last;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // The walk spacing of the LLR unit keeps the next vector's leaves out of
  // the table until pass D has read its last depth.
  no_update_in_finish_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      (m_valid_q || m1_valid_q || m2_valid_q || (d_valid_q && !d_last)) |-> !t_valid_q)
  else $error("pra_llr_table: table update during the finish of a vector");
`endif

endmodule
