// Memory model of the descriptor ring tests of the DMA and the lookaside top.

// Two descriptors that fail their checks: the first has K = 0 (cause 3) and
// the second a sample address off the 64-byte grid (cause 11). Each must
// give one descriptor read and one status write, and no data read.
localparam logic [63:0] RingBase = 64'h1000;
localparam logic [63:0] StatusBase = 64'h4_0000;
localparam logic [31:0] Done = 32'h8000_0000;

logic [511:0] descriptor[2];
logic [63:0] read_address[$];
logic [63:0] write_address[$];
logic [31:0] write_word[$];
int unsigned reads = 0;
int unsigned writes = 0;
int unsigned responses = 0;
int unsigned answered = 0;
int unsigned written = 0;
bit memory_on = 1'b0;

function automatic logic [511:0] make_descriptor(int unsigned k, logic [63:0] y_address,
                                                 logic [63:0] status_address);
  logic [511:0] bytes;
  bytes = '0;
  bytes[31:0] = 32'h0004_0220;  // 32 antennas, 2 layers, 4 REs
  bytes[63:32] = 32'h0000_1000 | 32'(k);  // 16 segments
  bytes[127:96] = 32'h0000_0180;  // alpha
  bytes[159:128] = 32'h0100_0000;  // N0
  bytes[191:160] = 32'h0000_1000;  // gain
  bytes[319:256] = 64'h1_0000;
  bytes[383:320] = y_address;
  bytes[447:384] = 64'h3_0000;
  bytes[511:448] = status_address;
  return bytes;
endfunction

// Requests are sampled at the falling edge and answered from 1 ns after
// the next rising edge. Every ready of the memory stays high.
always @(negedge clk_i) begin
  if (memory_on) begin
    if (axi_req.arvalid === 1'b1) begin
      read_address.push_back(axi_req.araddr);
      reads++;
      if (axi_req.arlen !== 8'd0 || axi_req.arsize !== 3'd6 || axi_req.arburst !== 2'd1 ||
          axi_req.arid !== 4'd0) begin
        gls_fail("descriptor read is not one 64-byte INCR beat on ID 0");
      end
    end
    if (axi_req.awvalid === 1'b1) begin
      write_address.push_back(axi_req.awaddr);
      if (axi_req.awlen !== 8'd0 || axi_req.awsize !== 3'd6 || axi_req.awid !== 4'd0) begin
        gls_fail("status write is not one 64-byte beat on ID 0");
      end
    end
    if (axi_req.wvalid === 1'b1) begin
      write_word.push_back(axi_req.wdata[31:0]);
      writes++;
      if (axi_req.wstrb !== 64'hf || axi_req.wlast !== 1'b1) begin
        gls_fail($sformatf("status write strobe %h last %b", axi_req.wstrb, axi_req.wlast));
      end
    end
    if (axi_rsp.bvalid === 1'b1 && axi_req.bready === 1'b1) responses++;
  end
end

always @(posedge clk_i) begin
  #1;
  if (memory_on) begin
    if (axi_rsp.rvalid === 1'b1 && axi_req.rready === 1'b1) axi_rsp.rvalid = 1'b0;
    if (axi_rsp.bvalid === 1'b1 && axi_req.bready === 1'b1) axi_rsp.bvalid = 1'b0;
    if (axi_rsp.rvalid !== 1'b1 && answered < read_address.size()) begin
      axi_rsp.rvalid = 1'b1;
      axi_rsp.rlast = 1'b1;
      axi_rsp.rresp = 2'd0;
      axi_rsp.rid = 4'd0;
      axi_rsp.rdata = descriptor[(read_address[answered]-RingBase)/64%2];
      answered++;
    end
    if (axi_rsp.bvalid !== 1'b1 && written < write_address.size() &&
        written < write_word.size()) begin
      axi_rsp.bvalid = 1'b1;
      axi_rsp.bresp = 2'd0;
      axi_rsp.bid = 4'd0;
      written++;
    end
  end
end

// Empties the model before a pass over the ring
task automatic ring_memory_clear();
  read_address.delete();
  write_address.delete();
  write_word.delete();
  reads = 0;
  writes = 0;
  responses = 0;
  answered = 0;
  written = 0;
endtask

task automatic ring_memory_open();
  axi_rsp = '0;
  axi_rsp.awready = 1'b1;
  axi_rsp.wready = 1'b1;
  axi_rsp.arready = 1'b1;
  memory_on = 1'b1;
endtask

// Two descriptor reads and two status writes, with the causes of the two descriptors
task automatic ring_memory_check();
  if (reads != 2 || read_address[0] !== RingBase || read_address[1] !== RingBase + 64) begin
    gls_fail($sformatf("%0d reads, expected the two descriptors", reads));
  end
  if (writes != 2 || write_address.size() != 2 || responses != 2) begin
    gls_fail($sformatf(
             "%0d status writes with %0d addresses and %0d responses, expected 2",
             writes,
             write_address.size(),
             responses
             ));
  end else begin
    if (write_address[0] !== StatusBase || write_word[0] !== (Done | 32'd3)) begin
      gls_fail($sformatf(
               "first status %h at %h, expected %h at %h",
               write_word[0],
               write_address[0],
               Done | 32'd3,
               StatusBase
               ));
    end
    if (write_address[1] !== StatusBase + 64 || write_word[1] !== (Done | 32'h1_000b)) begin
      gls_fail($sformatf(
               "second status %h at %h, expected %h at %h",
               write_word[1],
               write_address[1],
               Done | 32'h1_000b,
               StatusBase + 64
               ));
    end
  end
endtask
