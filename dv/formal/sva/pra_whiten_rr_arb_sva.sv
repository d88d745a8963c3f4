// Checker of the round-robin arbiter with the grant count of each waiting requester.
module pra_whiten_rr_arb_sva #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic            advance_i,
    input logic            grant_valid_i,
    input logic [IdxW-1:0] grant_idx_i
);

  logic sva_off;
  logic used;

  assign sva_off = !rst_ni;
  assign used = grant_valid_i && advance_i;

  // GRANTS PASSED OVER
  // Grants used by others while a requester waits. The count restarts when
  // the requester is served or drops its request.
  int unsigned passed_q[N];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < N; i++) begin
        passed_q[i] <= 0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req_i[i] || (used && (32'(grant_idx_i) == i))) begin
          passed_q[i] <= 0;
        end else if (used) begin
          passed_q[i] <= passed_q[i] + 1;
        end
      end
    end
  end

  // ASSERTIONS
  grant_when_request_a :
  assert property (@(posedge clk_i) disable iff (sva_off) grant_valid_i == (req_i != '0))
  else $error("pra_whiten_rr_arb: grant valid %0b with requests %b", grant_valid_i, req_i);

  for (genvar i = 0; i < N; i++) begin : gen_requester
    passed_bound_a :
    assert property (@(posedge clk_i) disable iff (sva_off) passed_q[i] < N)
    else $error("pra_whiten_rr_arb: requester %0d passed over %0d times", i, passed_q[i]);

    passed_over_c :
    cover property (@(posedge clk_i) disable iff (sva_off) passed_q[i] != 0);
  end

endmodule
