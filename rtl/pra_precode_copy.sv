// One copy of a control register that drives a group of RAM macros.

// Yosys merges identical flops (opt_merge), and the copies of a register are
// identical by design. Keep each copy in a module that is not flattened so
// that every copy reaches the netlist.
(* keep_hierarchy *)
module pra_precode_copy #(
    parameter int unsigned Width = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_o <= '0;
    end else begin
      q_o <= d_i;
    end
  end

endmodule
