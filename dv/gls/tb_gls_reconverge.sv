// Directed test of the X that the ASAP7 cell models give on a reconvergent cone.
`timescale 1ns / 10ps
module tb_gls_reconverge;

  // CONE
  // The cells of the D input of x_o[862] in the pra_chol_matrix netlist, with
  // the side inputs at their values in the cycle in which load_i is high. The
  // flop output reaches the last cell both inverted and direct, so the AND of
  // the two is 0 for every known value and X when the flop is X.
  logic q;  // flop output
  logic lower;  // OR of the lower bits of the entry
  logic load_bit;  // bit of the loaded value
  logic inverted_n;
  logic inverted;
  logic direct;
  logic d;

  OA211x2_ASAP7_75t_R u_inverted_n (
      .A1(1'b1),
      .A2(lower),
      .B (q),
      .C (1'b1),
      .Y (inverted_n)
  );

  INVx1_ASAP7_75t_R u_inverted (
      .A(inverted_n),
      .Y(inverted)
  );

  AO21x1_ASAP7_75t_R u_direct (
      .A1(1'b0),
      .A2(lower),
      .B (q),
      .Y (direct)
  );

  AO221x1_ASAP7_75t_R u_next (
      .A1(1'b0),
      .A2(1'b0),
      .B1(inverted),
      .B2(direct),
      .C (load_bit),
      .Y (d)
  );

  // CHECKS
  // With q known the next state is the loaded bit. With q at X it is X for a
  // loaded 0, which is what the netlist run shows.
  int unsigned errors = 0;
  logic [2:0] values = 3'b01x;

  initial begin
    for (int q_index = 0; q_index < 3; q_index++) begin
      for (int lower_index = 0; lower_index < 3; lower_index++) begin
        for (int bit_value = 0; bit_value < 2; bit_value++) begin
          logic expected;
          q = values[2-q_index];
          lower = values[2-lower_index];
          load_bit = 1'(bit_value);
          #1;
          expected = ($isunknown(q) && !load_bit) ? 1'bx : load_bit;
          $display("q=%b lower=%b load=%b: d=%b", q, lower, load_bit, d);
          if (d !== expected) begin
            $display("ERROR: d is %b, expected %b", d, expected);
            errors++;
          end
        end
      end
    end
    if (errors == 0) begin
      $display("GLS reconverge: PASS");
    end else begin
      $display("GLS reconverge: FAIL (%0d errors)", errors);
    end
    $finish;
  end

endmodule
