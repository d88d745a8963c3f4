// Directed test of the macro models used by the gate-level testbenches.
`timescale 1ns / 10ps
module tb_gls_macros;

  logic clk = 1'b0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // FAKERAM
  logic ce;
  logic we;
  logic [5:0] addr;
  logic [21:0] wd;
  logic [21:0] rd;

  fakeram_64x22 u_ram (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wd),
      .rd_out (rd)
  );

  // FAKEREGFILE
  logic ren;
  logic [4:0] raddr;
  logic [45:0] rdata;
  logic wen;
  logic [4:0] waddr;
  logic [45:0] wdata;
  logic [45:0] wmask;

  fakeregfile_32x46 u_regfile (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (ren),
      .raddr_in (raddr),
      .rdata_out(rdata),
      .wen_in   (wen),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in (wmask)
  );

  task automatic ram_cycle(logic enable, logic write, logic [5:0] address, logic [21:0] data);
    ce   = enable;
    we   = write;
    addr = address;
    wd   = data;
    @(posedge clk);
    #1;
  endtask

  task automatic regfile_cycle(logic read, logic [4:0] read_address, logic write,
                               logic [4:0] write_address, logic [45:0] data, logic [45:0] mask);
    ren   = read;
    raddr = read_address;
    wen   = write;
    waddr = write_address;
    wdata = data;
    wmask = mask;
    @(posedge clk);
    #1;
  endtask

  task automatic check(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      errors++;
      $display("ERROR: %s is %h, expected %h", what, seen, expected);
    end
  endtask

  initial begin
    #1;

    // Single port: X before a write, hold across idle cycles and writes
    ram_cycle(1'b1, 1'b0, 6'd3, '0);
    check("unwritten ram word", 64'(rd), {42'd0, 22'bx});
    ram_cycle(1'b1, 1'b1, 6'd3, 22'h2a5a5);
    ram_cycle(1'b1, 1'b0, 6'd3, '0);
    check("ram read", 64'(rd), 64'h2a5a5);
    ram_cycle(1'b0, 1'b0, 6'd9, '0);
    ram_cycle(1'b1, 1'b1, 6'd5, 22'h13c3c);
    check("ram data across an idle cycle and a write", 64'(rd), 64'h2a5a5);
    ram_cycle(1'b1, 1'b0, 6'd5, '0);
    check("ram second word", 64'(rd), 64'h13c3c);
    ram_cycle(1'b1, 1'b1, 6'bx, 22'h1);
    ram_cycle(1'b1, 1'b0, 6'd3, '0);
    check("ram word after a write to an unknown address", 64'(rd), {42'd0, 22'bx});

    // One read and one write port
    regfile_cycle(1'b1, 5'd7, 1'b0, 5'd0, '0, '1);
    check("unwritten regfile word", 64'(rdata), {18'd0, 46'bx});
    regfile_cycle(1'b0, 5'd0, 1'b1, 5'd7, 46'h1234_5678_9abc, '1);
    regfile_cycle(1'b1, 5'd7, 1'b0, 5'd0, '0, '1);
    check("regfile read", 64'(rdata), 64'h1234_5678_9abc);
    regfile_cycle(1'b0, 5'd0, 1'b1, 5'd9, 46'h0fed_cba9_8765, '1);
    check("regfile data across a write", 64'(rdata), 64'h1234_5678_9abc);
    regfile_cycle(1'b0, 5'd0, 1'b1, 5'd7, 46'h3fff_ffff_ffff, 46'h0000_ffff_0000);
    regfile_cycle(1'b1, 5'd7, 1'b0, 5'd0, '0, '1);
    check("regfile masked write", 64'(rdata), 64'h1234_ffff_9abc);
    regfile_cycle(1'b1, 5'd9, 1'b1, 5'd9, 46'h1, '1);
    check("regfile read of the word being written", 64'(rdata), {18'd0, 46'bx});
    regfile_cycle(1'b1, 5'd7, 1'b1, 5'd9, 46'h2, '1);
    check("regfile read beside a write", 64'(rdata), 64'h1234_ffff_9abc);
    regfile_cycle(1'b1, 5'd9, 1'b0, 5'd0, '0, '1);
    check("regfile word written beside a read", 64'(rdata), 64'h2);

    if (errors == 0) $display("GLS macros: PASS");
    else $display("GLS macros: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
