// Pipelined vectoring CORDIC giving the magnitude and angle of P_c.
module pra_cordic
  import pra_pkg::*;
  import pra_extend_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     advance_i,  // pipeline enable
    input  logic signed [   PcW-1:0] re_i,
    input  logic signed [   PcW-1:0] im_i,
    output logic        [  MagW-1:0] mag_o,
    output logic        [AngleW-1:0] theta_o
);

  localparam int unsigned ProductW = CordicW + 17;
  localparam logic signed [CordicAngleW-1:0] QuarterTurn = CordicAngleW'(1 << 18);
  localparam logic signed [CordicAngleW-1:0] HalfTurn = CordicAngleW'(1 << 19);

  function automatic logic signed [CordicAngleW-1:0] atan_step(int unsigned iteration);
    logic signed [CordicAngleW-1:0] step;
    unique case (iteration)
      0: step = 22'sd131072;
      1: step = 22'sd77376;
      2: step = 22'sd40884;
      3: step = 22'sd20753;
      4: step = 22'sd10417;
      5: step = 22'sd5213;
      6: step = 22'sd2607;
      7: step = 22'sd1304;
      8: step = 22'sd652;
      9: step = 22'sd326;
      10: step = 22'sd163;
      default: step = 22'sd81;
    endcase
    return step;
  endfunction

  logic signed [CordicW-1:0] x_q[2:CordicIter];
  logic signed [CordicW-1:0] y_q[2:CordicIter];
  logic [CordicIter-1:1] up_q[2:CordicIter];  // rotation directions so far
  logic [CordicIter:2] neg_re_q;
  logic [CordicIter:2] neg_im_q;

  // ITERATIONS 0 AND 1
  // Both shifts of iteration 1 are exact on 4a + 4b and 4b - 4a, so the pair
  // folds into one stage with the same result bits.
  logic signed [CordicW-1:0] abs_re;
  logic signed [CordicW-1:0] abs_im;
  logic im_wins;

  assign abs_re  = re_i < 0 ? -CordicW'(re_i) : CordicW'(re_i);
  assign abs_im  = im_i < 0 ? -CordicW'(im_i) : CordicW'(im_i);
  assign im_wins = abs_im >= abs_re;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      if (im_wins) begin
        x_q[2] <= (abs_re <<< 1) + (abs_im <<< 2) + (abs_im <<< 1);
        y_q[2] <= (abs_im <<< 1) - (abs_re <<< 2) - (abs_re <<< 1);
      end else begin
        x_q[2] <= (abs_re <<< 2) + (abs_re <<< 1) + (abs_im <<< 1);
        y_q[2] <= (abs_im <<< 2) + (abs_im <<< 1) - (abs_re <<< 1);
      end
      up_q[2] <= (CordicIter - 1)'(im_wins);
      neg_re_q[2] <= re_i < 0;
      neg_im_q[2] <= im_i < 0;
    end
  end

  // ITERATIONS 2 TO 11
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int i = 2; i < CordicIter; i++) begin
        if (y_q[i] >= 0) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        end
        up_q[i+1] <= up_q[i];
        up_q[i+1][i] <= y_q[i] >= 0;
        neg_re_q[i+1] <= neg_re_q[i];
        neg_im_q[i+1] <= neg_im_q[i];
      end
    end
  end

  // QUADRANT AND GAIN
  // The angle is summed once from the rotation directions instead of being
  // carried through the stages. With every step taken down, z = A_0 minus
  // the other steps, and each step taken up adds 2 A_i.
  logic signed [CordicAngleW-1:0] angle;
  logic signed [CordicAngleW-1:0] turn;
  logic [ProductW-1:0] product;

  always_comb begin
    angle = atan_step(0);
    for (int i = 1; i < CordicIter; i++) angle = angle - atan_step(i);
    for (int i = 1; i < CordicIter; i++) begin
      if (up_q[CordicIter][i]) angle = angle + (atan_step(i) <<< 1);
    end
    unique case ({
      neg_re_q[CordicIter], neg_im_q[CordicIter]
    })
      2'b00:   turn = angle;
      2'b10:   turn = HalfTurn - angle;
      2'b11:   turn = HalfTurn + angle;
      default: turn = (QuarterTurn <<< 2) - angle;
    endcase
  end

  // The rounding constant is one more partial product of the gain multiply.
  assign product = ProductW'(x_q[CordicIter]) * ProductW'(CordicGain) + ProductW'(1 << 23);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      mag_o   <= MagW'(product >> 24);
      theta_o <= AngleW'((turn + 22'sd8) >>> 4);
    end
  end

endmodule
