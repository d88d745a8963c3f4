// Pivot column and swept column of each step through the scale lanes, with M by layer.
module pra_chol_column #(
    parameter int unsigned Layers = 8,
    localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned TokenW = IdxW + 4,
    localparam int unsigned XW = 48,
    localparam int unsigned YW = 32,
    localparam int unsigned ShiftW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // STEPS AT THEIR TAPS
    input logic [TokenW-1:0] fetch_i,
    input logic [TokenW-2:0] operand_i,  // without the copy bit
    input logic [TokenW-2:0] prepare_i,
    input logic [TokenW-1:0] root_i,
    input logic [TokenW-2:0] subst_i,
    input logic [TokenW-1:0] column_i,

    // OPERANDS
    input logic signed [       1:0][Layers-1:0][Layers-1:0][1:0][XW-1:0] x_i,
    input logic        [Layers-1:0]                                      layers_i,
    input logic        [Layers-1:0]                                      active_i,
    input logic        [  IdxW-1:0]                                      pivot_i,
    input logic signed [    XW-1:0]                                      pivot_value_i,
    input logic signed [Layers-1:0][       1:0][    XW-1:0]              subst_v_i,
    input logic        [    YW-1:0]                                      root_y_i,
    input logic        [ShiftW-1:0]                                      root_shift_i,

    // RESULTS
    output logic signed [Layers-1:0][1:0][XW-1:0] u_o,
    output logic signed [Layers-1:0][Layers-1:0][1:0][XW-1:0] mlay_o,  // [layer][depth][im, re]
    output logic swept_valid_o,
    output logic swept_copy_o,
    output logic swept_transfer_o,
    output logic [IdxW-1:0] swept_pivot_o,
    output logic signed [Layers-1:0][1:0][XW-1:0] swept_o,
    output logic subst_write_o,
    output logic [IdxW-1:0] subst_row_o,
    output logic [Layers-1:0] subst_mask_o,
    output logic signed [Layers-1:0][1:0][XW-1:0] subst_value_o
);

  import pra_chol_pkg::cplx_t;
  import pra_chol_pkg::sat_x;
  import pra_chol_pkg::conj;

  // Same layout as the step token of pra_chol
  typedef struct packed {
    logic            valid;
    logic            copy;
    logic            factor;
    logic            last;
    logic [IdxW-1:0] index;
  } token_t;

  typedef struct packed {
    logic            valid;
    logic            factor;
    logic            last;
    logic [IdxW-1:0] index;
  } depth_token_t;

  typedef enum logic [1:0] {
    OpColumn,
    OpSwept,
    OpSubst,
    OpLast
  } op_e;

  typedef struct packed {
    op_e             op;
    logic            copy;
    logic            factor;
    logic            transfer;  // last sweep step of the first copy
    logic [IdxW-1:0] index;
    logic [IdxW-1:0] pivot;
  } scale_tag_t;

  token_t fetch;
  depth_token_t operand;
  depth_token_t prepare;
  token_t root;
  depth_token_t subst;
  token_t column;

  assign fetch   = fetch_i;
  assign operand = operand_i;
  assign prepare = prepare_i;
  assign root    = root_i;
  assign subst   = subst_i;
  assign column  = column_i;

  // ROOTS OF THE STEP
  // The swept column reuses the root three cycles later, and the
  // substitution reads the roots of phase 2 by depth.
  logic [YW-1:0] hold_y_q;
  logic [ShiftW-1:0] hold_shift_q;
  logic [Layers-1:0][YW-1:0] depth_y_q;
  logic [Layers-1:0][ShiftW-1:0] depth_shift_q;

  always_ff @(posedge clk_i) begin
    if (root.valid) begin
      hold_y_q <= root_y_i;
      hold_shift_q <= root_shift_i;
      if (root.factor) begin
        depth_y_q[root.index] <= root_y_i;
        depth_shift_q[root.index] <= root_shift_i;
      end
    end
  end

  // SCALE OPERANDS
  // The pivot column is fetched and conjugated while the root is computed.
  cplx_t fetch_q[Layers];
  logic [Layers-1:0] conj_q;
  cplx_t operand_q[Layers];
  logic [Layers-1:0] negate_q;

  // The last depth takes its operands from the substitution instead.
  always_ff @(posedge clk_i) begin
    logic [IdxW-1:0] pivot;
    pivot = fetch.factor ? pivot_i : fetch.index;
    if (fetch.valid && !(fetch.factor && fetch.last)) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        if (lane >= int'(pivot)) begin
          fetch_q[lane] <= x_i[fetch.copy][lane][pivot];
        end else begin
          fetch_q[lane] <= x_i[fetch.copy][pivot][lane];
        end
        conj_q[lane] <= lane < int'(pivot);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (operand.valid) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        cplx_t value;
        value = conj_q[lane] ? conj(fetch_q[lane]) : fetch_q[lane];
        negate_q[lane] <= 1'b0;
        if (!operand.factor) begin
          operand_q[lane] <= (layers_i[lane] && (lane != int'(operand.index))) ? value : '0;
        end else if (!operand.last) begin
          operand_q[lane] <= active_i[lane] ? value : '0;
          if (lane == int'(pivot_i)) begin
            operand_q[lane] <= {{XW{1'b0}}, pivot_value_i};
          end
        end else begin
          operand_q[lane] <= '0;
          if ((IdxW + 1)'(lane) < (IdxW + 1)'(operand.index)) begin
            operand_q[lane] <= subst_v_i[lane];
            negate_q[lane]  <= 1'b1;
          end else if (lane == int'(operand.index)) begin
            operand_q[lane] <= {{XW{1'b0}}, pivot_value_i};
          end
        end
      end
    end else if (prepare.valid && prepare.factor && !prepare.last) begin
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        operand_q[lane] <= ((IdxW + 1)'(lane) < (IdxW + 1)'(prepare.index)) ? subst_v_i[lane] : '0;
        negate_q[lane]  <= (IdxW + 1)'(lane) < (IdxW + 1)'(prepare.index);
      end
    end
  end

  // SCALE LANES
  // Ops: the pivot column at the root tap (with the substitution row of the
  // last depth beside it), the substitution row a cycle later in phase 2, and
  // the swept column of the sweep three cycles later.
  logic scale_valid;
  logic signed [Layers-1:0][1:0][XW-1:0] scale_v;
  logic [Layers-1:0] scale_negate;
  logic [YW-1:0] scale_y;
  logic [ShiftW-1:0] scale_shift;
  scale_tag_t scale_tag;
  logic scale_out_valid;
  scale_tag_t scale_out_tag;

  always_comb begin
    scale_valid = 1'b0;
    scale_tag = '0;
    scale_y = root_y_i;
    scale_shift = root_shift_i;
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      scale_v[lane] = operand_q[lane];
    end
    scale_negate = negate_q;
    if (root.valid) begin
      scale_valid = 1'b1;
      scale_tag = '{
          op: (root.factor && root.last) ? OpLast : OpColumn,
          copy: root.copy,
          factor: root.factor,
          transfer: 1'b0,
          index: root.index,
          pivot: root.factor ? pivot_i : root.index
      };
    end else if (subst.valid && subst.factor && !subst.last && (subst.index != '0)) begin
      scale_valid = 1'b1;
      scale_tag = '{
          op: OpSubst,
          copy: 1'b0,
          factor: 1'b1,
          transfer: 1'b0,
          index: subst.index,
          pivot: pivot_i
      };
      scale_y = depth_y_q[subst.index];
      scale_shift = depth_shift_q[subst.index];
    end else if (column.valid && !column.factor) begin
      scale_valid = 1'b1;
      scale_tag = '{
          op: OpSwept,
          copy: column.copy,
          factor: 1'b0,
          transfer: column.last && !column.copy,
          index: column.index,
          pivot: column.index
      };
      scale_y = hold_y_q;
      scale_shift = hold_shift_q;
      for (int unsigned lane = 0; lane < Layers; lane++) begin
        scale_v[lane] = u_o[lane];
      end
      scale_negate = '0;
    end
  end

  pra_chol_scale #(
      .Lanes(Layers),
      .tag_t(scale_tag_t)
  ) u_scale (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (scale_valid),
      .v_i     (scale_v),
      .negate_i(scale_negate),
      .narrow_i(scale_negate),
      .y_i     (scale_y),
      .shift_i (scale_shift),
      .tag_i   (scale_tag),
      .valid_o (scale_out_valid),
      .u_o     (subst_value_o),
      .tag_o   (scale_out_tag)
  );

  // SCALE RESULTS

  // The matrix store reads the swept flags with swept_valid_o only. They are
  // reset anyway so that every control output is known after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swept_valid_o    <= 1'b0;
      swept_copy_o     <= 1'b0;
      swept_transfer_o <= 1'b0;
      swept_pivot_o    <= '0;
    end else begin
      swept_valid_o <= scale_out_valid && (scale_out_tag.op == OpSwept);
      if (scale_out_valid && (scale_out_tag.op == OpSwept)) begin
        swept_copy_o     <= scale_out_tag.copy;
        swept_transfer_o <= scale_out_tag.transfer;
        swept_pivot_o    <= scale_out_tag.pivot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_out_valid) begin
      unique case (scale_out_tag.op)
        OpColumn: begin
          for (int unsigned lane = 0; lane < Layers; lane++) begin
            u_o[lane] <= subst_value_o[lane];
            if (scale_out_tag.factor) begin
              mlay_o[lane][scale_out_tag.index] <= subst_value_o[lane];
            end
          end
        end
        OpLast: begin
          for (int unsigned lane = 0; lane < Layers; lane++) begin
            mlay_o[lane][scale_out_tag.index] <= (lane == int'(scale_out_tag.pivot))
                ? subst_value_o[scale_out_tag.index] : '0;
          end
        end
        OpSwept: begin
          for (int unsigned lane = 0; lane < Layers; lane++) begin
            swept_o[lane] <= subst_value_o[lane];
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    subst_write_o = scale_out_valid && ((scale_out_tag.op == OpSubst) || (scale_out_tag.op == OpLast));
    subst_row_o = scale_out_tag.index;
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      subst_mask_o[lane] = (IdxW + 1)'(lane) < (IdxW + 1)'(scale_out_tag.index);
    end
  end

endmodule
