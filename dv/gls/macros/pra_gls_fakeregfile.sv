// One-read one-write fakeregfile model that holds its read data between reads.
module pra_gls_fakeregfile #(
    parameter int unsigned Words = 32,
    parameter int unsigned Bits  = 46,
    parameter int unsigned AddrW = 5
) (
    input  logic             rclk,
    input  logic             wclk,
    input  logic             ren_in,
    input  logic [AddrW-1:0] raddr_in,
    output logic [ Bits-1:0] rdata_out,
    input  logic             wen_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [ Bits-1:0] wdata_in,
    input  logic [ Bits-1:0] wmask_in
);

  logic [Bits-1:0] mem[Words];

  // WRITE PORT
  // A write with an unknown enable, address or mask bit spoils every bit it
  // might have written.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in) && !$isunknown(wmask_in)) begin
      if (waddr_in < Words) begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end else if (wen_in !== 1'b0) begin
      for (int word = 0; word < Words; word++) begin
        if ($isunknown(waddr_in) || waddr_in == word) begin
          for (int bit_index = 0; bit_index < Bits; bit_index++) begin
            if (wmask_in[bit_index] !== 1'b0) begin
              mem[word][bit_index] <= 1'bx;
            end
          end
        end
      end
    end
  end

  // READ PORT
  // The Liberty model gives no read-during-write behaviour, so a read of the
  // word being written in the same cycle returns X.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if ($isunknown(raddr_in) || raddr_in >= Words) begin
        rdata_out <= 'x;
      end else if (wen_in !== 1'b0 && ($isunknown(waddr_in) || waddr_in == raddr_in)) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 'x;
    end
  end

endmodule
