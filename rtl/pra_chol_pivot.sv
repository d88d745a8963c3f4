// Pivot seeds, V-BLAST choice and Newton steps of the factorization roots.
module pra_chol_pivot #(
    parameter int unsigned Layers = 8,
    localparam int unsigned IdxW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned XW = 48,
    localparam int unsigned YW = 32,
    localparam int unsigned ShiftW = 5
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic signed       [Layers-1:0][XW-1:0] diag_i,          // first copy
    input  logic signed       [    XW-1:0]         aux_i,           // second copy or noise
    input  logic                                   aux_raw_i,       // noise, not floored
    input  pra_pkg::pra_qam_e [Layers-1:0]         qam_i,
    input  logic              [Layers-1:0]         active_i,
    input  logic                                   select_i,
    input  logic                                   select_aux_i,
    input  logic                                   select_best_i,
    input  logic              [  IdxW-1:0]         select_index_i,
    input  logic                                   scalar_i,
    output logic              [Layers-1:0]         select_o,
    output logic              [  IdxW-1:0]         index_o,
    output logic signed       [    XW-1:0]         pivot_o,         // floored
    output logic                                   floored_o,
    output logic                                   root_valid_o,
    output logic              [    YW-1:0]         root_y_o,
    output logic              [ShiftW-1:0]         root_shift_o,
    output logic                                   root_scalar_o
);

  import pra_pkg::*;

  localparam int unsigned KeyW = XW + 9;
  localparam logic signed [XW-1:0] Floor = 48'sd24576;  // about 2.29e-5 at 30 fraction bits

  // SEEDS
  // Every diagonal of the first copy has its own normalization and table, so
  // a phase 2 pivot is chosen while its seed is looked up. The extra lane
  // serves the second copy and the noise root.
  logic signed [XW-1:0] raw[Layers+1];
  logic [XW-1:0] seed_x[Layers+1];
  logic [ShiftW-1:0] seed_shift[Layers+1];
  logic [31:0] seed_mant[Layers+1];
  logic [15:0] seed_value[Layers+1];
  logic [31:0] seed_square[Layers+1];
  logic [Layers:0] floored_q;
  logic signed [KeyW-1:0] key_q[Layers];

  // 1 / c^2 of the layer as shifts and adds
  function automatic logic signed [KeyW-1:0] weigh(logic signed [XW-1:0] value, pra_qam_e qam);
    logic signed [KeyW-1:0] wide;
    wide = KeyW'(value);
    unique case (qam)
      QamQpsk: return wide <<< 1;
      Qam16:   return (wide <<< 3) + (wide <<< 1);
      Qam64:   return (wide <<< 5) + (wide <<< 3) + (wide <<< 1);
      default: return (wide <<< 7) + (wide <<< 5) + (wide <<< 3) + (wide <<< 1);
    endcase
  endfunction

  always_comb begin
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      raw[lane] = diag_i[lane];
    end
    raw[Layers] = aux_i;
  end

  for (genvar lane = 0; lane <= Layers; lane++) begin : gen_seed
    logic [XW-1:0] floored;
    assign floored = ((raw[lane] < Floor) && !(lane == Layers && aux_raw_i)) ? Floor : raw[lane];

    pra_chol_seed u_seed (
        .clk_i   (clk_i),
        .x_i     (floored),
        .x_o     (seed_x[lane]),
        .shift_o (seed_shift[lane]),
        .mant_o  (seed_mant[lane]),
        .seed_o  (seed_value[lane]),
        .square_o(seed_square[lane])
    );
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane <= Layers; lane++) begin
      floored_q[lane] <= raw[lane] < Floor;
    end
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      key_q[lane] <= weigh(raw[lane], qam_i[lane]);
    end
  end

  // SELECTION
  // Smallest key among the active layers, ties to the lower layer
  logic [Layers-1:0] best;
  logic [  Layers:0] select;

  always_comb begin
    for (int unsigned lane = 0; lane < Layers; lane++) begin
      best[lane] = active_i[lane];
      for (int unsigned other = 0; other < Layers; other++) begin
        if ((other != lane) && active_i[other]) begin
          if (other < lane) begin
            best[lane] &= key_q[lane] < key_q[other];
          end else begin
            best[lane] &= key_q[lane] <= key_q[other];
          end
        end
      end
    end
    select = '0;
    if (select_i && select_aux_i) begin
      select[Layers] = 1'b1;
    end else if (select_i && select_best_i) begin
      select[Layers-1:0] = best;
    end else if (select_i) begin
      select[(IdxW+1)'(select_index_i)] = 1'b1;
    end
    select_o  = select[Layers-1:0];
    index_o   = '0;
    pivot_o   = '0;
    floored_o = 1'b0;
    for (int unsigned lane = 0; lane <= Layers; lane++) begin
      if (select[lane]) begin
        index_o |= IdxW'(lane);
        pivot_o |= seed_x[lane];
        floored_o |= floored_q[lane];
      end
    end
  end

  // NEWTON STEPS
  logic newton_valid_q;
  logic newton_scalar_q;
  logic [ShiftW-1:0] newton_shift_q;
  logic [31:0] newton_mant_q;
  logic [15:0] newton_seed_q;
  logic [31:0] newton_square_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      newton_valid_q <= 1'b0;
    end else begin
      newton_valid_q <= |select;
    end
  end

  always_ff @(posedge clk_i) begin
    newton_scalar_q <= scalar_i;
    newton_shift_q  <= '0;
    newton_mant_q   <= '0;
    newton_seed_q   <= '0;
    newton_square_q <= '0;
    for (int unsigned lane = 0; lane <= Layers; lane++) begin
      if (select[lane]) begin
        newton_shift_q  <= seed_shift[lane];
        newton_mant_q   <= seed_mant[lane];
        newton_seed_q   <= seed_value[lane];
        newton_square_q <= seed_square[lane];
      end
    end
  end

  pra_chol_newton #(
      .tag_t(logic)
  ) u_newton (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (newton_valid_q),
      .mant_i  (newton_mant_q),
      .seed_i  (newton_seed_q),
      .square_i(newton_square_q),
      .shift_i (newton_shift_q),
      .tag_i   (newton_scalar_q),
      .valid_o (root_valid_o),
      .y_o     (root_y_o),
      .shift_o (root_shift_o),
      .tag_o   (root_scalar_o)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  one_pivot_a :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(select))
  else $error("pra_chol_pivot: more than one pivot selected");
`endif

endmodule
