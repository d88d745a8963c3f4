// Hands whitened vectors to the engines in RE order with their ROB tags.
module pra_dispatch #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type vec_t = pra_pkg::pra_vec_t,
    localparam int unsigned NumEngines = Cfg.num_engines,
    localparam int unsigned TagW = pra_pkg::RobIdxW
) (
    input logic clk_i,
    input logic rst_ni,

    // Vectors in RE order
    input  logic in_valid_i,
    input  vec_t in_i,
    output logic in_ready_o,

    // Engines and ROB banks
    output logic [NumEngines-1:0]           vec_valid_o,
    output vec_t                            vec_o      [NumEngines],
    input  logic [NumEngines-1:0]           vec_ready_i,
    input  logic [NumEngines-1:0]           rob_free_i,
    input  logic [NumEngines-1:0][TagW-1:0] rob_tag_i,
    output logic [NumEngines-1:0]           rob_alloc_o
);

  localparam int unsigned EngineW = (NumEngines > 1) ? $clog2(NumEngines) : 1;

  logic [NumEngines-1:0] eligible;
  logic                  choice_valid;
  logic [   EngineW-1:0] choice;
  logic                  handshake;

  assign eligible   = vec_ready_i & rob_free_i;
  assign handshake  = in_valid_i && choice_valid;
  assign in_ready_o = choice_valid;

  // ENGINE CHOICE
  pra_whiten_rr_arb #(
      .N(NumEngines)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (eligible),
      .advance_i    (in_valid_i),
      .grant_valid_o(choice_valid),
      .grant_idx_o  (choice)
  );

  // OUTPUTS
  always_comb begin
    vec_valid_o = '0;
    rob_alloc_o = '0;
    vec_valid_o[choice] = handshake;
    rob_alloc_o[choice] = handshake;
    for (int engine = 0; engine < NumEngines; engine++) begin
      vec_o[engine] = in_i;
      vec_o[engine].tag = rob_tag_i[engine];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  input_stable_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      in_valid_i && !in_ready_o |=> in_valid_i && $stable(
      in_i
  ));

  one_vector_a :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(vec_valid_o));

  valid_only_when_taken_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      (vec_valid_o & ~(vec_ready_i & rob_free_i)) == '0);

  alloc_with_vector_a :
  assert property (@(posedge clk_i) disable iff (in_reset) rob_alloc_o == vec_valid_o);
`endif

endmodule
