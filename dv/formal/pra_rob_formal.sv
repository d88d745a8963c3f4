// Formal harness of the reorder buffer with two engines and two slots each.
module pra_rob_formal (
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input logic                          [1:0]                       rob_alloc_i,
    input logic                          [1:0]                       wr_valid_i,
    input logic                          [1:0][pra_pkg::RobIdxW-1:0] wr_tag_i,
    input pra_engine_pkg::pra_rob_info_t [1:0]                       wr_info_i,
    input logic                                                      out_ready_i
);

  import pra_pkg::*;

  localparam int unsigned Engines = 2;
  localparam int unsigned Depth = 2;
  localparam int unsigned SlotIdxW = $clog2(Depth);
  localparam int unsigned SerialW = 3;  // at most seven records in flight
  localparam int unsigned Serials = 1 << SerialW;
  localparam int unsigned ReleaseBound = 3;  // head written to record popped

  localparam pra_cfg_t Cfg = '{
      variant: VariantInline,
      max_rx: 16,
      num_engines: Engines,
      max_layers: 2,
      max_k: 4,
      bank_depth: 4,
      max_segments: 2,
      ps_blocks: 1,
      psk_per_ps: 1,
      mac_lanes: 4,
      ctx_slots: 2,
      job_queue_depth: 2,
      engine_queue_depth: 0,
      engine_max_vectors: 1,
      engine_loop_vectors: 1,
      stage_contexts: 4,
      rob_depth: Depth,
      axi_data_width: 64,
      axi_addr_width: 32,
      axi_id_width: 1,
      axi_max_bursts: 2
  };

  // The record carries the dispatch serial of its slot, so order and count
  // can be read at the output.
  typedef struct packed {
    logic [SerialW-1:0] serial;
    logic [RobIdxW-1:0] tag;
  } rec_t;

  typedef enum logic [1:0] {
    SlotFree,
    SlotReserved,
    SlotWritten
  } slot_state_e;

  // DUT
  logic [Engines-1:0] rob_free;
  logic [Engines-1:0][RobIdxW-1:0] rob_tag;
  rec_t [Engines-1:0] wr_rec;
  logic out_valid;
  rec_t out_rec;

  pra_rob #(
      .Cfg  (Cfg),
      .rec_t(rec_t)
  ) u_rob (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rob_free_o   (rob_free),
      .rob_tag_o    (rob_tag),
      .rob_alloc_i  (rob_alloc_i),
      .wr_valid_i   (wr_valid_i),
      .wr_rec_i     (wr_rec),
      .wr_info_i    (wr_info_i),
      .out_valid_o  (out_valid),
      .out_rec_o    (out_rec),
      .out_ready_i  (out_ready_i),
      .high_water_o (),
      .max_latency_o(),
      .late_o       ()
  );

  // GHOST STATE
  slot_state_e [Engines-1:0][Depth-1:0] slot_state_q;
  logic [Engines-1:0][Depth-1:0][SerialW-1:0] slot_serial_q;
  slot_state_e [Serials-1:0] serial_state_q;
  logic [SerialW-1:0] alloc_serial_q;
  logic [SerialW-1:0] pop_serial_q;
  logic [7:0] head_wait_q;
  logic out_held_q;
  logic head_stuck_q;
  rec_t out_rec_q;
  logic out_pop;

  assign out_pop = out_valid && out_ready_i;

  for (genvar e = 0; e < Engines; e++) begin : gen_write
    always_comb begin
      wr_rec[e].tag = wr_tag_i[e];
      wr_rec[e].serial = slot_serial_q[e][wr_tag_i[e][SlotIdxW-1:0]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_state_q <= '0;
      slot_serial_q <= '0;
      serial_state_q <= '0;
      alloc_serial_q <= '0;
      pop_serial_q <= '0;
      head_wait_q <= '0;
      out_held_q <= 1'b0;
      head_stuck_q <= 1'b0;
      out_rec_q <= '0;
    end else begin
      for (int e = 0; e < Engines; e++) begin
        if (rob_alloc_i[e]) begin
          slot_state_q[e][rob_tag[e][SlotIdxW-1:0]] <= SlotReserved;
          slot_serial_q[e][rob_tag[e][SlotIdxW-1:0]] <= alloc_serial_q;
          serial_state_q[alloc_serial_q] <= SlotReserved;
        end
        if (wr_valid_i[e]) begin
          slot_state_q[e][wr_tag_i[e][SlotIdxW-1:0]] <= SlotWritten;
          serial_state_q[wr_rec[e].serial] <= SlotWritten;
        end
        if (u_rob.release_en[e]) begin
          slot_state_q[e][u_rob.release_ptr_q[e][SlotIdxW-1:0]] <= SlotFree;
        end
      end
      if (|rob_alloc_i) begin
        alloc_serial_q <= alloc_serial_q + 1'b1;
      end
      if (out_pop) begin
        serial_state_q[out_rec.serial] <= SlotFree;
        pop_serial_q <= pop_serial_q + 1'b1;
      end

      // Cycles the oldest record waits once written, with the sink ready
      if (out_pop || !out_ready_i || (serial_state_q[pop_serial_q] != SlotWritten)) begin
        head_wait_q <= '0;
      end else begin
        head_wait_q <= head_wait_q + 1'b1;
      end

      out_held_q <= out_valid && !out_ready_i;
      head_stuck_q <= u_rob.head_ready && !u_rob.issue && out_ready_i;
      out_rec_q <= out_rec;
    end
  end

  // A slot written in the last cycle still has its record in the write stage
  function automatic logic [SerialW-1:0] mem_serial(int unsigned engine, int unsigned slot);
    if (u_rob.write_valid_q[engine] && (32'(u_rob.write_slot_q[engine]) == slot)) begin
      return u_rob.write_rec_q[engine].serial;
    end
    if (engine == 0) return u_rob.gen_bank[0].u_bank.gen_model.mem_q[slot].serial;
    return u_rob.gen_bank[1].u_bank.gen_model.mem_q[slot].serial;
  endfunction

  // ENGINE CONTRACT
  // Reset in the first step, because the flops start from any value
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end


  always_comb begin
    assume (!first_q || !rst_ni);
    assume (rob_alloc_i != 2'b11);
    for (int e = 0; e < Engines; e++) begin
      assume (!rob_alloc_i[e] || rob_free[e]);
      assume (!wr_valid_i[e] || (32'(wr_tag_i[e]) < Depth));
      assume (!wr_valid_i[e] || (slot_state_q[e][wr_tag_i[e][SlotIdxW-1:0]] == SlotReserved));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      for (int e = 0; e < Engines; e++) begin
        // Allocation into a free slot
        assert (!rob_alloc_i[e] ||
            ((32'(rob_tag[e]) < Depth) && (slot_state_q[e][rob_tag[e][SlotIdxW-1:0]] == SlotFree)));

        // Release of a written slot
        assert (!u_rob.release_en[e] ||
            (slot_state_q[e][u_rob.release_ptr_q[e][SlotIdxW-1:0]] == SlotWritten));

        // The unit accepts exactly the reserved, unwritten slots
        for (int s = 0; s < Depth; s++) begin
          assert ((slot_state_q[e][s] == SlotReserved) ==
              (({1'b0, SlotIdxW'(s) - u_rob.release_ptr_q[e][SlotIdxW-1:0]} < u_rob.count_q[e])
              && !u_rob.full_q[e][s]));
          assert ((slot_state_q[e][s] != SlotFree) ==
              ({1'b0, SlotIdxW'(s) - u_rob.release_ptr_q[e][SlotIdxW-1:0]} < u_rob.count_q[e]));
          assert ((slot_state_q[e][s] == SlotWritten) == u_rob.full_q[e][s]);
        end
        assert (u_rob.alloc_ptr_q[e][SlotIdxW-1:0] ==
            u_rob.release_ptr_q[e][SlotIdxW-1:0] + SlotIdxW'(u_rob.count_q[e]));
        assert (32'(u_rob.count_q[e]) <= Depth);
        assert ((32'(u_rob.alloc_ptr_q[e]) < Depth) && (32'(u_rob.release_ptr_q[e]) < Depth));
      end

    end
  end

`ifdef ROB_ORDER
  always_comb begin
    if (rst_ni) begin
      // Serials do not wrap while in flight
      serial_free_a : assert (!(|rob_alloc_i) || (serial_state_q[alloc_serial_q] == SlotFree));

      // Records leave once each and in dispatch order
      pop_order_a : assert (!out_pop || (out_rec.serial == pop_serial_q));
      pop_written_a : assert (!out_pop || (serial_state_q[out_rec.serial] == SlotWritten));

      // Output held under backpressure
      out_stable_a : assert (!out_held_q || (out_valid && (out_rec == out_rec_q)));

      // Written head leaves within the bound
      head_progress_a : assert (32'(head_wait_q) < ReleaseBound);
      head_issue_a : assert (!head_stuck_q || u_rob.issue || !out_ready_i);
    end
  end

  // INDUCTION INVARIANTS
  // Records in flight, oldest first: the output buffer, the bank read under
  // way, then the dispatch list. Each holds the next serial.
  localparam int unsigned ListDepth = Engines * Depth;
  localparam int unsigned OutDepth = 3;

  logic [SerialW-1:0] in_flight;
  logic [SerialW-1:0] list_serial;
  logic [ListDepth-1:0] list_ok;
  logic [Engines-1:0][1:0] list_per_engine;

  always_comb begin
    logic [1:0] entry;
    logic [0:0] engine;
    logic [Engines-1:0][1:0] rank;
    in_flight = SerialW'(u_rob.u_list.level_q) + SerialW'(u_rob.u_out.level_q) +
        SerialW'(u_rob.read_pending_q);
    list_serial = pop_serial_q + SerialW'(u_rob.u_out.level_q) + SerialW'(u_rob.read_pending_q);
    rank = '0;
    list_ok = '1;
    for (int k = 0; k < ListDepth; k++) begin
      entry  = 2'(u_rob.u_list.head_q + 2'(k));
      engine = u_rob.u_list.data_q[entry];
      if (32'(k) < 32'(u_rob.u_list.level_q)) begin
        list_ok[k] = (slot_serial_q[engine][1'(u_rob.release_ptr_q[engine] + rank[engine])] ==
            SerialW'(list_serial + SerialW'(k))) &&
            (slot_state_q[engine][1'(u_rob.release_ptr_q[engine] + rank[engine])] != SlotFree) &&
            (serial_state_q[SerialW'(list_serial + SerialW'(k))] ==
            slot_state_q[engine][1'(u_rob.release_ptr_q[engine] + rank[engine])]);
        rank[engine] = rank[engine] + 1'b1;
      end
    end
    list_per_engine = rank;
  end

  always_comb begin
    if (rst_ni) begin
      assert (32'(u_rob.u_list.level_q) + 32'(u_rob.u_out.level_q) + 32'(u_rob.read_pending_q) <
          Serials);
      assert (SerialW'(alloc_serial_q - pop_serial_q) == in_flight);
      for (int s = 0; s < Serials; s++) begin
        assert ((serial_state_q[s] != SlotFree) ==
            (SerialW'(SerialW'(s) - pop_serial_q) < in_flight));
      end
      assert (list_ok == '1);
      assert (32'(u_rob.u_list.level_q) <= ListDepth);
      for (int e = 0; e < Engines; e++) begin
        assert (32'(list_per_engine[e]) == 32'(u_rob.count_q[e]));
        for (int s = 0; s < Depth; s++) begin
          if (slot_state_q[e][s] == SlotWritten) begin
            assert (mem_serial(e, s) == slot_serial_q[e][s]);
          end
        end
      end
      for (int k = 0; k < OutDepth; k++) begin
        if (32'(k) < 32'(u_rob.u_out.level_q)) begin
          assert (u_rob.u_out.data_q[2'((32'(u_rob.u_out.head_q) + k) % OutDepth)].serial ==
              SerialW'(pop_serial_q + SerialW'(k)));
          assert (serial_state_q[SerialW'(pop_serial_q+SerialW'(k))] == SlotWritten);
        end
      end
      if (u_rob.read_pending_q) begin
        assert ((u_rob.forward_q ? u_rob.forward_rec_q.serial :
            u_rob.bank_rdata[u_rob.read_engine_q].serial) ==
            SerialW'(pop_serial_q + SerialW'(u_rob.u_out.level_q)));
        assert (serial_state_q[SerialW'(pop_serial_q+SerialW'(u_rob.u_out.level_q))] == SlotWritten);
      end
      assert (32'(u_rob.u_out.tail_q) == (32'(u_rob.u_out.head_q) + 32'(u_rob.u_out.level_q)) % OutDepth);
      assert (32'(u_rob.u_out.head_q) < OutDepth);
      assert (32'(u_rob.u_list.tail_q) == (32'(u_rob.u_list.head_q) + 32'(u_rob.u_list.level_q)) %
          ListDepth);
      assert (!out_held_q || ((u_rob.u_out.level_q != '0) &&
          (out_rec_q == u_rob.u_out.data_q[u_rob.u_out.head_q])));
      assert (!head_stuck_q || (u_rob.head_ready &&
          (32'(u_rob.u_out.level_q) + 32'(u_rob.read_pending_q) < OutDepth)));
      assert ((head_wait_q == '0) || u_rob.read_pending_q || (u_rob.u_out.level_q != '0));
      assert ((32'(head_wait_q) < 2) || (u_rob.u_out.level_q != '0));
    end
  end

  // States the bounded run must reach
  always_comb begin
    if (rst_ni) begin
      cover ((32'(u_rob.count_q[0]) == Depth) && (32'(u_rob.count_q[1]) == Depth));
      cover (u_rob.u_out.level_q == 2'd3);
      cover (out_pop && (pop_serial_q == '1));
      cover (32'(head_wait_q) == ReleaseBound - 1);
    end
  end
`endif

endmodule
