// Formal harness of the round-robin arbiter with four requesters.
module pra_whiten_rr_arb_formal (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] req_i,
    input logic       advance_i
);

  localparam int unsigned N = 4;

  // DUT
  logic grant_valid;
  logic [1:0] grant_idx;

  pra_whiten_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (req_i),
      .advance_i    (advance_i),
      .grant_valid_o(grant_valid),
      .grant_idx_o  (grant_idx)
  );

  // Reset in the first step, because the flops start from any value
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (!first_q || !rst_ni);
  end

  // GRANTS PASSED OVER
  // A count per requester of the grants used by others while it was
  // requesting. It restarts when the requester is served or drops out.
  logic [N-1:0][2:0] passed_q;
  logic used;

  assign used = grant_valid && advance_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req_i[i] || (used && (32'(grant_idx) == i))) begin
          passed_q[i] <= '0;
        end else if (used) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      grant_is_request_a : assert (!grant_valid || req_i[grant_idx]);
      grant_when_request_a : assert (grant_valid == (req_i != '0));
      for (int i = 0; i < N; i++) begin
        assert (32'(passed_q[i]) < N);

        // Every grant passed over moves the pointer closer
        assert (32'(passed_q[i]) + ((i + N - 32'(u_arb.start_q)) % N) < N);
      end
    end
  end

endmodule
