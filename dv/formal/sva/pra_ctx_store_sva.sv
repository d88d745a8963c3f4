// Checker of the context store against reference counts taken from its ports.
module pra_ctx_store_sva #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    localparam int unsigned NumEngines = Cfg.num_engines,
    localparam int unsigned Slots = Cfg.ctx_slots,
    localparam int unsigned SlotW = pra_pkg::SlotW,
    localparam int unsigned ReCntW = pra_pkg::ReCntW
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             enable_i,
    input logic                             load_ready_i,
    input logic [     SlotW-1:0]            load_slot_i,
    input logic [    ReCntW-1:0]            load_count_i,
    input logic [NumEngines-1:0]            release_valid_i,
    input logic [NumEngines-1:0][SlotW-1:0] release_slot_i,
    input logic                             load_row_i,
    input logic [     SlotW-1:0]            row_slot_i,
    input logic [    ReCntW-1:0]            count_i        [Slots]
);

  logic sva_off;

  assign sva_off = !rst_ni;

  // REFERENCE COUNTS
  // Loads minus releases per slot, from the ports alone
  int owned_q [Slots];
  int released[Slots];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      released[slot] = 0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (enable_i && release_valid_i[engine] && (32'(release_slot_i[engine]) == slot)) begin
          released[slot] += 1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        owned_q[slot] <= 0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        owned_q[slot] <= owned_q[slot] - released[slot]
            + ((load_ready_i && (32'(load_slot_i) == slot)) ? 32'(load_count_i) : 0);
      end
    end
  end

  // ASSERTIONS
  load_free_slot_a :
  assert property (@(posedge clk_i) disable iff (sva_off) load_row_i |-> owned_q[row_slot_i] == 0)
  else
    $error(
        "pra_ctx_store: row written into slot %0d that holds %0d vectors",
        row_slot_i,
        owned_q[row_slot_i]
    );

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    count_is_reference_a :
    assert property (@(posedge clk_i) disable iff (sva_off) 32'(count_i[slot]) == owned_q[slot])
    else
      $error(
          "pra_ctx_store: slot %0d count %0d, loads less releases %0d",
          slot,
          count_i[slot],
          owned_q[slot]
      );

    reload_c :
    cover property (@(posedge clk_i) disable iff (sva_off)
        owned_q[slot] != 0 ##1 owned_q[slot] == 0 ##[1:$] load_ready_i && 32'(load_slot_i) == slot);
  end

endmodule
