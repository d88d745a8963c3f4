// Load slot of the context store as pra_whiten samples it, for the M42 proof.
module pra_ctx_store_slot_view #(
    parameter int unsigned SlotW = 2
) (
    input logic             load_ready_i,
    input logic [SlotW-1:0] load_slot_i
);

  // The proof compares this wire in place of load_slot_o, because pra_whiten
  // stores the slot only in a cycle with load_ready_o.
  (* keep *) logic [SlotW-1:0] slot_seen;

  assign slot_seen = load_ready_i ? load_slot_i : '0;

endmodule

bind pra_ctx_store pra_ctx_store_slot_view #(
    .SlotW(SlotW)
) u_slot_view (
    .load_ready_i(load_ready_o),
    .load_slot_i (load_slot_o)
);
