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

  logic signed [CordicW-1:0] x_q[CordicIter+1];
  logic signed [CordicW-1:0] y_q[CordicIter+1];
  logic signed [CordicAngleW-1:0] z_q[CordicIter+1];
  logic [CordicIter:0] neg_re_q;
  logic [CordicIter:0] neg_im_q;

  // FOLD AND ITERATE
  logic signed [PcW:0] abs_re;
  logic signed [PcW:0] abs_im;

  assign abs_re = re_i < 0 ? -(PcW + 1)'(re_i) : (PcW + 1)'(re_i);
  assign abs_im = im_i < 0 ? -(PcW + 1)'(im_i) : (PcW + 1)'(im_i);

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      x_q[0] <= CordicW'(abs_re) <<< 2;
      y_q[0] <= CordicW'(abs_im) <<< 2;
      z_q[0] <= '0;
      neg_re_q[0] <= re_i < 0;
      neg_im_q[0] <= im_i < 0;
      for (int i = 0; i < CordicIter; i++) begin
        if (y_q[i] >= 0) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] + atan_step(i);
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] - atan_step(i);
        end
        neg_re_q[i+1] <= neg_re_q[i];
        neg_im_q[i+1] <= neg_im_q[i];
      end
    end
  end

  // QUADRANT AND GAIN
  logic signed [CordicAngleW-1:0] turn;
  logic [AngleW-1:0] theta_d;
  logic [ProductW-1:0] product_q;
  logic [AngleW-1:0] theta_q;

  always_comb begin
    unique case ({
      neg_re_q[CordicIter], neg_im_q[CordicIter]
    })
      2'b00:   turn = z_q[CordicIter];
      2'b10:   turn = HalfTurn - z_q[CordicIter];
      2'b11:   turn = HalfTurn + z_q[CordicIter];
      default: turn = (QuarterTurn <<< 2) - z_q[CordicIter];
    endcase
    theta_d = AngleW'((turn + 22'sd8) >>> 4);
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      product_q <= ProductW'(x_q[CordicIter]) * ProductW'(CordicGain);
      theta_q   <= theta_d;
      mag_o     <= MagW'((product_q + ProductW'(1 << 23)) >> 24);
      theta_o   <= theta_q;
    end
  end

endmodule
