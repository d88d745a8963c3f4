// Round-robin arbiter that starts its search after the last grant.
module pra_whiten_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,      // the grant was used this cycle
    output logic            grant_valid_o,
    output logic [IdxW-1:0] grant_idx_o
);

  logic [IdxW-1:0] start_q;

  // SEARCH
  // The lowest request at or above start_q wins, else the lowest request.
  // Two find-first-set steps on masked vectors keep the search at log depth
  // for the 20 requesters of the context store.
  logic [N-1:0] upper;
  logic [N-1:0] pending;
  logic [N-1:0] onehot;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      upper[index] = req_i[index] && (index >= 32'(start_q));
    end
    pending = (|upper) ? upper : req_i;
    onehot = pending & ~(pending - 1'b1);
    grant_valid_o = |req_i;
    grant_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (onehot[index]) begin
        grant_idx_o |= IdxW'(index);
      end
    end
  end

  // POINTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      start_q <= (32'(grant_idx_o) == N - 1) ? '0 : grant_idx_o + 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  start_in_range_a :
  assert property (@(posedge clk_i) 32'(start_q) < N);

  grant_is_request_a :
  assert property (@(posedge clk_i) grant_valid_o |-> req_i[grant_idx_o]);
`endif

endmodule
