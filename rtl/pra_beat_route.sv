// Output registers that hand each framed beat to the consumers it targets.
module pra_beat_route #(
    parameter int unsigned NumOut = 2,
    parameter type beat_t = pra_pkg::pra_beat_t
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               beat_valid_i,
    output logic               beat_ready_o,
    input  beat_t              beat_i,
    input  logic  [NumOut-1:0] target_i,
    output logic  [NumOut-1:0] valid_o,
    input  logic  [NumOut-1:0] ready_i,
    output beat_t [NumOut-1:0] beat_o
);

  logic [NumOut-1:0] valid_q;
  beat_t [NumOut-1:0] beat_q;
  logic take;

  // A beat waits until every consumer it targets has room
  assign beat_ready_o = &((~valid_q | ready_i) | ~target_i);
  assign take = beat_valid_i && beat_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int o = 0; o < NumOut; o++) begin
        if (take && target_i[o]) begin
          valid_q[o] <= 1'b1;
        end else if (ready_i[o]) begin
          valid_q[o] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int o = 0; o < NumOut; o++) begin
      if (take && target_i[o]) begin
        beat_q[o] <= beat_i;
      end
    end
  end

  assign valid_o = valid_q;
  assign beat_o  = beat_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // A copy of the reset for disable iff, because Verilator reports rst_ni
  // there as a synchronous use of an asynchronous reset.
  logic sva_off;
  assign sva_off = !rst_ni;

  for (genvar o = 0; o < NumOut; o++) begin : gen_out_sva
    out_stable_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        valid_q[o] && !ready_i[o] |=> valid_q[o] && $stable(
        beat_q[o]
    ))
    else $error("pra_beat_route: output %0d changed while stalled", o);
  end
`endif

endmodule
