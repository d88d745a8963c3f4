// Checker of the sorter with tallies of the paths taken, stored and dropped.
module pra_asort_sva #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type child_t = pra_pkg::pra_child_t,
    localparam int unsigned Segments = Cfg.max_segments,
    localparam int unsigned CountW = $clog2(Cfg.bank_depth + 1)
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   child_valid_i,
    input logic                                   child_ready_i,
    input child_t                                 child_i,
    input logic                                   drop_i,
    input logic                                   s1_child_i,
    input logic                                   s2_child_i,
    input logic                                   s2_write_i,
    input logic                                   s2_bank_i,
    input logic   [1:0]                           release_now_i,
    input logic   [1:0][Segments-1:0][CountW-1:0] count_i
);

  logic sva_off;
  logic child_take;

  assign sva_off = !rst_ni;
  assign child_take = child_valid_i && child_ready_i && !child_i.eoa;

  // TALLIES
  // Paths taken, stored and dropped, and stored in each bank since its release
  int unsigned taken_q;
  int unsigned stored_q;
  int unsigned dropped_q;
  int unsigned bank_stored_q[2];
  int unsigned in_flight;
  int unsigned bank_count[2];

  assign in_flight = 32'(s1_child_i) + 32'(s2_child_i);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_count[b] = 0;
      for (int i = 0; i < Segments; i++) begin
        bank_count[b] += 32'(count_i[b][i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 0;
      stored_q <= 0;
      dropped_q <= 0;
      bank_stored_q[0] <= 0;
      bank_stored_q[1] <= 0;
    end else begin
      taken_q   <= taken_q + 32'(child_take);
      stored_q  <= stored_q + 32'(s2_write_i);
      dropped_q <= dropped_q + 32'(drop_i);
      for (int b = 0; b < 2; b++) begin
        if (release_now_i[b]) begin
          bank_stored_q[b] <= 0;
        end else if (s2_write_i && (s2_bank_i == 1'(b))) begin
          bank_stored_q[b] <= bank_stored_q[b] + 1;
        end
      end
    end
  end

  // ASSERTIONS
  nothing_lost_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      taken_q == stored_q + dropped_q + in_flight)
  else
    $error(
        "pra_asort: %0d paths taken, %0d stored, %0d dropped, %0d in flight",
        taken_q,
        stored_q,
        dropped_q,
        in_flight
    );

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    bank_count_a :
    assert property (@(posedge clk_i) disable iff (sva_off) bank_count[b] == bank_stored_q[b])
    else
      $error(
          "pra_asort: bank %0d counts %0d paths, %0d stored since its release",
          b,
          bank_count[b],
          bank_stored_q[b]
      );
  end

  drop_c :
  cover property (@(posedge clk_i) disable iff (sva_off) drop_i);

endmodule
