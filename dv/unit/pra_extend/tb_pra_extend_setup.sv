// Table set-up time of pra_extend, measured at its vector port.
module tb_pra_extend_setup (
    input logic clk_i,
    input logic rst_ni,
    input logic vec_valid_i,
    input logic vec_ready_o
);

  localparam int unsigned SetupCycles = 9;  // vec_ready_o low after each accepted vector

  logic        measuring_q;
  int unsigned low_cycles_q;
  int unsigned setups_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measuring_q  <= 1'b0;
      low_cycles_q <= 0;
    end else begin
      // A vector can be taken in the cycle that ends a set-up, so the check
      // comes first and the new measurement starts after it.
      if (measuring_q) begin
        if (vec_ready_o) begin
          if (low_cycles_q != SetupCycles) begin
            $error("tb_pra_extend: vec_ready_o low for %0d cycles after a vector, expected %0d",
                   low_cycles_q, SetupCycles);
          end
          measuring_q <= 1'b0;
          setups_q    <= setups_q + 1;
        end else if (low_cycles_q >= SetupCycles) begin
          $error("tb_pra_extend: vec_ready_o still low %0d cycles after a vector, expected %0d",
                 low_cycles_q + 1, SetupCycles);
        end else begin
          low_cycles_q <= low_cycles_q + 1;
        end
      end

      if (vec_valid_i && vec_ready_o) begin
        measuring_q  <= 1'b1;
        low_cycles_q <= 0;
      end
    end
  end

  initial setups_q = 0;

  final begin
    if (setups_q == 0) begin
      $error("tb_pra_extend: no table set-up was measured");
    end else begin
      $display("tb_pra_extend: %0d table set-ups of %0d cycles", setups_q, SetupCycles);
    end
  end

endmodule

bind tb_pra_extend tb_pra_extend_setup u_setup (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .vec_valid_i(vec_valid_i),
    .vec_ready_o(vec_ready_o)
);
