// Single-port fakeram model that holds its read data between reads.
module pra_gls_fakeram #(
    parameter int unsigned Words = 64,
    parameter int unsigned Bits  = 22,
    parameter int unsigned AddrW = 6
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [ Bits-1:0] wd_in,
    output logic [ Bits-1:0] rd_out
);

  logic [Bits-1:0] mem[Words];

  // An unknown address or enable spoils every word it might have written
  task automatic spoil_all();
    for (int word = 0; word < Words; word++) begin
      mem[word] <= 'x;
    end
  endtask

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= ($isunknown(addr_in) || addr_in >= Words) ? 'x : mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      if ($isunknown(addr_in)) begin
        spoil_all();
      end else if (addr_in < Words) begin
        mem[addr_in] <= wd_in;
      end
    end else if (ce_in !== 1'b0) begin
      rd_out <= 'x;
      if ($isunknown(addr_in)) begin
        spoil_all();
      end else if (addr_in < Words) begin
        mem[addr_in] <= 'x;
      end
    end
  end

endmodule
