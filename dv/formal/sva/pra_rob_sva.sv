// Checker of the reorder buffer with a slot map and the records of every dispatch serial.
module pra_rob_sva #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    localparam int unsigned Engines = Cfg.num_engines,
    localparam int unsigned EngineW = (Engines > 1) ? $clog2(Engines) : 1,
    localparam int unsigned Depth = Cfg.rob_depth,
    localparam int unsigned TagW = pra_pkg::RobIdxW,
    localparam int unsigned ListDepth = Engines * Depth,
    localparam int unsigned ListCountW = $clog2(ListDepth + 1),
    localparam int unsigned ListIdxW = $clog2(ListDepth),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned OutDepth = 3,
    localparam int unsigned OutCountW = $clog2(OutDepth + 1),
    localparam int unsigned OutIdxW = $clog2(OutDepth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic [Engines-1:0]           rob_alloc_i,
    input logic [Engines-1:0][TagW-1:0] rob_tag_i,
    input logic [Engines-1:0]           wr_valid_i,
    input rec_t [Engines-1:0]           wr_rec_i,
    input logic                         out_valid_i,
    input rec_t                         out_rec_i,
    input logic                         out_ready_i,

    // Bank state
    input logic [Engines-1:0]             release_en_i,
    input logic [Engines-1:0][  TagW-1:0] alloc_ptr_i,
    input logic [Engines-1:0][  TagW-1:0] release_ptr_i,
    input logic [Engines-1:0][CountW-1:0] count_i,
    input logic [Engines-1:0][ Depth-1:0] full_i,

    // Dispatch list and output buffer
    input logic [ ListDepth-1:0][EngineW-1:0] list_i,
    input logic [  ListIdxW-1:0]              list_head_i,
    input logic [  ListIdxW-1:0]              list_tail_i,
    input logic [ListCountW-1:0]              list_count_i,
    input rec_t [  OutDepth-1:0]              out_buffer_i,
    input logic [ OutCountW-1:0]              out_count_i,
    input logic [   OutIdxW-1:0]              out_rd_i,
    input logic [   OutIdxW-1:0]              out_wr_i,
    input logic                               read_pending_i,
    input logic [   EngineW-1:0]              read_engine_i,
    input logic                               forward_i,
    input rec_t                               forward_rec_i,
    input rec_t [   Engines-1:0]              bank_rdata_i
);

  // Records in flight never exceed the list, the output buffer and one read.
  localparam int unsigned SerialW = $clog2(ListDepth + OutDepth + 1);
  localparam int unsigned Serials = 1 << SerialW;
  localparam int unsigned ReleaseBound = 3;  // head written to record popped

  typedef enum logic [1:0] {
    SlotFree,
    SlotReserved,
    SlotWritten
  } slot_state_e;

  logic sva_off;
  logic out_pop;
  logic alloc_any;

  assign sva_off   = !rst_ni;
  assign out_pop   = out_valid_i && out_ready_i;
  assign alloc_any = rob_alloc_i != '0;

  // SLOT MAP
  // Every bank slot as free, reserved or written, with the dispatch serial
  // of its allocation, and the record written under every serial
  slot_state_e slot_state_q[Engines][Depth];
  logic [SerialW-1:0] slot_serial_q[Engines][Depth];
  slot_state_e serial_state_q[Serials];
  rec_t serial_rec_q[Serials];
  logic [SerialW-1:0] alloc_serial_q;
  logic [SerialW-1:0] pop_serial_q;

  function automatic int unsigned slot_of(logic [TagW-1:0] tag);
    return 32'(tag) % Depth;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Engines; e++) begin
        for (int s = 0; s < Depth; s++) begin
          slot_state_q[e][s]  <= SlotFree;
          slot_serial_q[e][s] <= '0;
        end
      end
      for (int n = 0; n < Serials; n++) begin
        serial_state_q[n] <= SlotFree;
      end
      alloc_serial_q <= '0;
      pop_serial_q   <= '0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        if (rob_alloc_i[e]) begin
          slot_state_q[e][slot_of(rob_tag_i[e])] <= SlotReserved;
          slot_serial_q[e][slot_of(rob_tag_i[e])] <= alloc_serial_q;
          serial_state_q[alloc_serial_q] <= SlotReserved;
        end
        if (wr_valid_i[e]) begin
          slot_state_q[e][slot_of(wr_rec_i[e].tag)] <= SlotWritten;
          serial_state_q[slot_serial_q[e][slot_of(wr_rec_i[e].tag)]] <= SlotWritten;
        end
        if (release_en_i[e]) begin
          slot_state_q[e][slot_of(release_ptr_i[e])] <= SlotFree;
        end
      end
      if (alloc_any) begin
        alloc_serial_q <= alloc_serial_q + 1'b1;
      end
      if (out_pop) begin
        serial_state_q[pop_serial_q] <= SlotFree;
        pop_serial_q <= pop_serial_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Engines; e++) begin
      if (wr_valid_i[e]) begin
        serial_rec_q[slot_serial_q[e][slot_of(wr_rec_i[e].tag)]] <= wr_rec_i[e];
      end
    end
  end

  // RECORDS IN FLIGHT
  // Oldest first: the output buffer, the bank read under way, then the
  // dispatch list. Each holds the next serial, and a list entry names the
  // bank slot that holds its record.
  logic [SerialW-1:0] in_flight;
  logic [SerialW-1:0] read_serial;
  logic [SerialW-1:0] list_serial;
  logic window_ok;
  logic list_ok;
  logic out_ok;
  logic rank_ok;

  always_comb begin
    int unsigned rank[Engines];
    int unsigned engine;
    int unsigned slot;
    logic [SerialW-1:0] serial;

    in_flight   = SerialW'(list_count_i) + SerialW'(out_count_i) + SerialW'(read_pending_i);
    read_serial = pop_serial_q + SerialW'(out_count_i);
    list_serial = read_serial + SerialW'(read_pending_i);

    window_ok   = 1'b1;
    for (int n = 0; n < Serials; n++) begin
      if ((serial_state_q[n] != SlotFree) != (SerialW'(SerialW'(n) - pop_serial_q) < in_flight)) begin
        window_ok = 1'b0;
      end
    end

    out_ok = 1'b1;
    for (int k = 0; k < OutDepth; k++) begin
      serial = pop_serial_q + SerialW'(k);
      if ((k < 32'(out_count_i)) && ((serial_state_q[serial] != SlotWritten) ||
          (out_buffer_i[(32'(out_rd_i) + k) % OutDepth] != serial_rec_q[serial]))) begin
        out_ok = 1'b0;
      end
    end

    for (int e = 0; e < Engines; e++) begin
      rank[e] = 0;
    end
    list_ok = 1'b1;
    for (int k = 0; k < ListDepth; k++) begin
      if (k < 32'(list_count_i)) begin
        engine = 32'(list_i[(32'(list_head_i)+k)%ListDepth]);
        slot   = (32'(release_ptr_i[engine]) + rank[engine]) % Depth;
        serial = list_serial + SerialW'(k);
        if ((slot_serial_q[engine][slot] != serial) || (slot_state_q[engine][slot] == SlotFree) ||
            (serial_state_q[serial] != slot_state_q[engine][slot])) begin
          list_ok = 1'b0;
        end
        rank[engine] += 1;
      end
    end
    rank_ok = 1'b1;
    for (int e = 0; e < Engines; e++) begin
      if (rank[e] != 32'(count_i[e])) begin
        rank_ok = 1'b0;
      end
    end
  end

  // Cycles in which the oldest record is written and the sink is ready but
  // the record does not leave
  logic head_waiting;

  assign head_waiting = (serial_state_q[pop_serial_q] == SlotWritten) && out_ready_i && !out_pop;

  // ASSERTIONS
  // Ownership of every slot
  for (genvar e = 0; e < Engines; e++) begin : gen_engine
    alloc_free_slot_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        rob_alloc_i[e] |-> 32'(rob_tag_i[e]) < Depth &&
        slot_state_q[e][slot_of(
        rob_tag_i[e]
    )] == SlotFree)
    else $error("pra_rob: engine %0d given slot %0d that is not free", e, rob_tag_i[e]);

    release_written_slot_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        release_en_i[e] |-> slot_state_q[e][slot_of(
        release_ptr_i[e]
    )] == SlotWritten)
    else $error("pra_rob: engine %0d slot %0d released unwritten", e, release_ptr_i[e]);

    pointers_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        32'(count_i[e]) <= Depth && 32'(alloc_ptr_i[e]) < Depth && 32'(release_ptr_i[e]) < Depth &&
        32'(alloc_ptr_i[e]) == (32'(release_ptr_i[e]) + 32'(count_i[e])) % Depth)
    else
      $error(
          "pra_rob: engine %0d pointers %0d and %0d with count %0d",
          e,
          alloc_ptr_i[e],
          release_ptr_i[e],
          count_i[e]
      );

    for (genvar s = 0; s < Depth; s++) begin : gen_slot
      logic in_window;

      assign in_window = ((s + Depth - 32'(release_ptr_i[e])) % Depth) < 32'(count_i[e]);

      slot_view_a :
      assert property (@(posedge clk_i) disable iff (sva_off)
          (slot_state_q[e][s] != SlotFree) == in_window &&
          (slot_state_q[e][s] == SlotWritten) == full_i[e][s])
      else $error("pra_rob: engine %0d slot %0d is %s in the map", e, s, slot_state_q[e][s].name());
    end
  end

  // Order, once each, and progress
  serial_free_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      alloc_any |-> serial_state_q[alloc_serial_q] == SlotFree)
  else $error("pra_rob: more than %0d records in flight", Serials - 1);

  pop_in_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      out_pop |-> serial_state_q[pop_serial_q] == SlotWritten &&
      out_rec_i == serial_rec_q[pop_serial_q])
  else $error("pra_rob: record popped is not the one written under serial %0d", pop_serial_q);

  head_progress_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      head_waiting [* ReleaseBound - 1] |=> !head_waiting)
  else $error("pra_rob: written head held for %0d cycles", ReleaseBound);

  // Records in flight
  in_flight_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      SerialW'(alloc_serial_q - pop_serial_q) == in_flight && window_ok)
  else
    $error(
        "pra_rob: %0d serials in flight, the unit holds %0d",
        SerialW'(alloc_serial_q - pop_serial_q),
        in_flight
    );

  list_serials_a :
  assert property (@(posedge clk_i) disable iff (sva_off) list_ok && rank_ok)
  else $error("pra_rob: dispatch list out of step with the slot map");

  out_records_a :
  assert property (@(posedge clk_i) disable iff (sva_off) out_ok)
  else $error("pra_rob: output buffer out of serial order");

  read_record_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      read_pending_i |-> serial_state_q[read_serial] == SlotWritten &&
      (forward_i ? forward_rec_i : bank_rdata_i[read_engine_i]) == serial_rec_q[read_serial])
  else $error("pra_rob: bank read returned a record other than serial %0d", read_serial);

  ring_pointers_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      32'(out_rd_i) < OutDepth &&
      32'(out_wr_i) == (32'(out_rd_i) + 32'(out_count_i)) % OutDepth &&
      32'(list_tail_i) == (32'(list_head_i) + 32'(list_count_i)) % ListDepth)
  else $error("pra_rob: ring pointers out of step with their counts");

  // Reach
  head_waits_c :
  cover property (@(posedge clk_i) disable iff (sva_off) head_waiting [* ReleaseBound - 1]);

  forward_c :
  cover property (@(posedge clk_i) disable iff (sva_off) read_pending_i && forward_i);

endmodule
