// Counter that hands out the event pulses of several sources one per cycle.
module pra_event_queue #(
    parameter int unsigned Sources = 4,
    parameter int unsigned Backlog = 10,  // most events ever pending
    localparam int unsigned PendingW = $clog2(Backlog + 1),
    localparam int unsigned SumW = $clog2(Sources + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [ Sources-1:0] event_i,
    output logic                event_o,
    output logic [PendingW-1:0] pending_o
);

  logic [PendingW-1:0] pending_q;
  logic [SumW-1:0] arrivals;

  always_comb begin
    arrivals = '0;
    for (int s = 0; s < Sources; s++) begin
      arrivals = arrivals + SumW'(event_i[s]);
    end
  end

  assign event_o = (pending_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(arrivals) - PendingW'(event_o);
    end
  end

  assign pending_o = pending_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  no_wrap_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(pending_q) + 32'(arrivals) - 32'(event_o) < (32'd1 << PendingW))
  else $error("pra_event_queue: %0d events pending and %0d arriving", pending_q, arrivals);
`endif

endmodule
