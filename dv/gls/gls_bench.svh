// Clock, reset and X checks shared by the gate-level testbenches.

`define GLS_KNOWN(sig) \
  if ($isunknown(sig)) begin \
    gls_fail($sformatf("%s is %b", `"sig`", sig)); \
  end

`define GLS_LOW(sig) \
  if (sig !== '0) begin \
    gls_fail($sformatf("%s is %b, expected low", `"sig`", sig)); \
  end

localparam int unsigned ResetCycles = 5;
localparam int unsigned IdleCycles = 100;
int unsigned error_limit = 20;  // +error_limit=<n> shows more

logic clk_i = 1'b0;
logic rst_ni;
int unsigned cycle = 0;
int unsigned errors = 0;
bit check_known = 1'b0;  // control outputs must be 0 or 1
bit check_quiet = 1'b0;  // in reset and the first cycle after it
bit x_payload = 1'b0;  // +x_payload drives X on idle payload inputs

`define GLS_PAYLOAD (x_payload ? 'x : '0)

always #5 clk_i = ~clk_i;

always @(posedge clk_i) begin
  cycle <= cycle + 1;
end

function automatic void gls_fail(string message);
  errors++;
  if (errors == 1) void'($value$plusargs("error_limit=%d", error_limit));
  if (errors <= error_limit) begin
    $display("ERROR cycle %0d: %s", cycle, message);
  end
endfunction

// RESET SEQUENCE
// The including testbench defines drive_idle.
// Reset is asserted from time 0, before the first clock edge. It rises 1 ns
// after an edge, as it would from the reset synchronizer flop.
task automatic gls_reset();
  x_payload = $test$plusargs("x_payload");
  rst_ni = 1'b0;
  drive_idle();
  check_quiet = 1'b1;
  repeat (ResetCycles) @(posedge clk_i);
  #1 rst_ni = 1'b1;
  check_known = 1'b1;
  @(posedge clk_i);
  #1 check_quiet = 1'b0;
endtask

// A reset in mid-traffic starts 1 ns after the edge at which the caller
// returns, so a transfer of that edge is the last one before it.
task automatic gls_reset_mid();
  rst_ni = 1'b0;
  drive_idle();
  check_quiet = 1'b1;
  repeat (ResetCycles) @(posedge clk_i);
  #1 rst_ni = 1'b1;
  @(posedge clk_i);
  #1 check_quiet = 1'b0;
endtask

task automatic gls_idle(int unsigned cycles);
  drive_idle();
  repeat (cycles) @(posedge clk_i);
endtask

task automatic gls_finish(string unit_name);
  if (errors == 0) begin
    $display("GLS %s: PASS (%0d cycles)", unit_name, cycle);
  end else begin
    $display("GLS %s: FAIL (%0d errors)", unit_name, errors);
  end
  $finish;
endtask
