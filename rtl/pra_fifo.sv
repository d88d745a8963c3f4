// Flop FIFO with push and pop strobes and a level count.
module pra_fifo #(
    parameter type data_t = logic,
    parameter int unsigned Depth = 4,
    localparam int unsigned IdxW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned LevelW = $clog2(Depth + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  data_t              data_i,
    input  logic               pop_i,
    output data_t              data_o,
    output logic               empty_o,
    output logic               full_o,
    output logic  [LevelW-1:0] level_o
);

  localparam logic [IdxW-1:0] LastIdx = IdxW'(Depth - 1);

  if (Depth < 1) begin : gen_depth_check
    $error("pra_fifo: depth %0d", Depth);
  end

  // POINTERS AND LEVEL
  logic [  IdxW-1:0] head_q;
  logic [  IdxW-1:0] tail_q;
  logic [LevelW-1:0] level_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      level_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= (tail_q == LastIdx) ? '0 : tail_q + 1'b1;
      end
      if (pop_i) begin
        head_q <= (head_q == LastIdx) ? '0 : head_q + 1'b1;
      end
      level_q <= level_q + LevelW'(push_i) - LevelW'(pop_i);
    end
  end

  // STORAGE
  data_t [Depth-1:0] data_q;

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      data_q[tail_q] <= data_i;
    end
  end

  assign data_o  = data_q[head_q];
  assign empty_o = (level_q == '0);
  assign full_o  = (32'(level_q) == Depth);
  assign level_o = level_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // Push serial of every entry, so the pops can be checked against the order
  // of the pushes
  logic [Depth-1:0][31:0] serial_q;
  logic [31:0] push_serial_q;
  logic [31:0] pop_serial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_serial_q <= '0;
      pop_serial_q  <= '0;
    end else begin
      push_serial_q <= push_serial_q + 32'(push_i);
      pop_serial_q  <= pop_serial_q + 32'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      serial_q[tail_q] <= push_serial_q;
    end
  end

  no_push_when_full_a :
  assert property (@(posedge clk_i) disable iff (sva_off) push_i |-> !full_o)
  else $error("pra_fifo: push into a full FIFO");

  no_pop_when_empty_a :
  assert property (@(posedge clk_i) disable iff (sva_off) pop_i |-> !empty_o)
  else $error("pra_fifo: pop from an empty FIFO");

  level_in_range_a :
  assert property (@(posedge clk_i) disable iff (sva_off) 32'(level_q) <= Depth)
  else $error("pra_fifo: level %0d above depth %0d", level_q, Depth);

  pointers_agree_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(tail_q) == (32'(head_q) + 32'(level_q)) % Depth)
  else $error("pra_fifo: head %0d and tail %0d for level %0d", head_q, tail_q, level_q);

  pop_in_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      pop_i |-> (serial_q[head_q] == pop_serial_q) && (push_serial_q - pop_serial_q == 32'(level_q)))
  else $error("pra_fifo: entry %0d popped as entry %0d", serial_q[head_q], pop_serial_q);
`endif

endmodule
