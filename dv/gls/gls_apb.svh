// APB master tasks shared by the gate-level testbenches of the register block.

logic [31:0] read_data;
logic slave_error;

task automatic apb_access(bit write, logic [11:0] address, logic [31:0] write_data);
  apb_req.paddr = address;
  apb_req.psel = 1'b1;
  apb_req.penable = 1'b0;
  apb_req.pwrite = write;
  apb_req.pwdata = write_data;
  apb_req.pstrb = 4'hf;
  @(posedge clk_i);
  #1 apb_req.penable = 1'b1;
  do @(negedge clk_i); while (apb_rsp.pready !== 1'b1);
  read_data   = apb_rsp.prdata;
  slave_error = apb_rsp.pslverr;
  @(posedge clk_i);
  #1 apb_req = '0;
endtask

task automatic expect_read(logic [11:0] address, logic [31:0] value, bit error);
  apb_access(1'b0, address, '0);
  if (read_data !== value || slave_error !== error) begin
    gls_fail($sformatf(
             "read of 0x%03h gave 0x%08h with PSLVERR %b, expected 0x%08h and %b",
             address,
             read_data,
             slave_error,
             value,
             error
             ));
  end
endtask

task automatic expect_irq(bit level);
  @(negedge clk_i);
  if (irq !== level) gls_fail($sformatf("irq_o is %b, expected %b", irq, level));
endtask

// A read of ID whose access phase falls in the first cycle after reset must
// complete in two cycles
task automatic gls_reset_read_id();
  int unsigned ready_cycles = 0;
  fork
    gls_reset();
    begin
      wait (rst_ni === 1'b0);
      repeat (ResetCycles - 1) @(posedge clk_i);
      #1;
      apb_req = '0;
      apb_req.paddr = RegId;
      apb_req.psel = 1'b1;
      @(posedge clk_i);
      #1 apb_req.penable = 1'b1;
      do begin
        @(negedge clk_i);
        ready_cycles++;
      end while (apb_rsp.pready !== 1'b1);
      if (ready_cycles != 2 || apb_rsp.prdata !== IdValue) begin
        gls_fail($sformatf(
                 "first access took %0d cycles and read 0x%08h", ready_cycles, apb_rsp.prdata));
      end
      @(posedge clk_i);
      #1 apb_req = '0;
    end
  join
endtask

// Interrupt on, cleared, and raised again by an unmapped access
task automatic expect_irq_sequence();
  apb_access(1'b1, RegIrqEnable, 32'h7ff);
  expect_irq(1'b1);
  apb_access(1'b1, RegStatus, 32'(1 << PushRefused));
  expect_irq(1'b0);
  expect_read(RegUnmapped, '0, 1'b1);
  expect_irq(1'b1);
  expect_read(RegStatus, 32'(1 << ApbError), 1'b0);
endtask
