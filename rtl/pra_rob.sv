// Reorder buffer with one bank per engine and a dispatch-order list.
module pra_rob #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type rec_t = pra_pkg::pra_llr_rec_t,
    parameter type info_t = pra_engine_pkg::pra_rob_info_t,
    localparam int unsigned Engines = Cfg.num_engines,
    localparam int unsigned EngineW = (Engines > 1) ? $clog2(Engines) : 1,
    localparam int unsigned Depth = Cfg.rob_depth,
    localparam int unsigned TagW = pra_pkg::RobIdxW,
    localparam int unsigned ListDepth = Engines * Depth,
    localparam int unsigned ListCountW = $clog2(ListDepth + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic  [   Engines-1:0]           rob_free_o,
    output logic  [   Engines-1:0][TagW-1:0] rob_tag_o,
    input  logic  [   Engines-1:0]           rob_alloc_i,
    input  logic  [   Engines-1:0]           wr_valid_i,
    input  rec_t  [   Engines-1:0]           wr_rec_i,
    input  info_t [   Engines-1:0]           wr_info_i,
    output logic                             out_valid_o,
    output rec_t                             out_rec_o,
    input  logic                             out_ready_i,
    output logic  [ListCountW-1:0]           high_water_o,
    output logic  [          31:0]           max_latency_o,
    output logic                             late_o
);

  import pra_pkg::*;
  import pra_engine_pkg::*;

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned BankAddrW = $clog2(Depth);
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam logic [31:0] WaitCycles = 32'(wait_bound(
      Cfg.rob_depth, Cfg.max_k, Cfg.max_segments, Cfg.max_layers
  ));

  // Tags are slot indices and must fit the shared tag field. A bank must
  // hold every vector its engine can have, so dispatch never waits on a
  // busy engine.
  if (Depth > RobDepth || Depth < 2) begin : gen_depth_check
    $error("pra_rob: rob_depth must lie in 2..RobDepth");
  end
  if (Depth < Cfg.engine_queue_depth + Cfg.engine_max_vectors + 1) begin : gen_size_check
    $error("pra_rob: rob_depth below the vectors an engine can hold");
  end

  // RESET RELEASE
  // Allocation opens one cycle after reset ends.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // CYCLE COUNTER
  logic [31:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 32'd1;
    end
  end

  // BANK POINTERS
  logic [Engines-1:0][TagW-1:0] alloc_ptr_q;
  logic [Engines-1:0][TagW-1:0] release_ptr_q;
  logic [Engines-1:0][CountW-1:0] count_q;
  logic [Engines-1:0][Depth-1:0] full_q;
  logic [Engines-1:0][Depth-1:0][31:0] start_q;  // dispatch cycle
  logic [Engines-1:0] release_en;

  function automatic logic [TagW-1:0] next_slot(logic [TagW-1:0] slot);
    return (32'(slot) == Depth - 1) ? '0 : slot + 1'b1;
  endfunction

  for (genvar e = 0; e < Engines; e++) begin : gen_bank_state
    assign rob_free_o[e] = open_q && (32'(count_q[e]) < Depth);
    assign rob_tag_o[e]  = alloc_ptr_q[e];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        alloc_ptr_q[e] <= '0;
        release_ptr_q[e] <= '0;
        count_q[e] <= '0;
        full_q[e] <= '0;
      end else begin
        if (rob_alloc_i[e]) begin
          alloc_ptr_q[e] <= next_slot(alloc_ptr_q[e]);
        end
        if (release_en[e]) begin
          release_ptr_q[e] <= next_slot(release_ptr_q[e]);
        end
        count_q[e] <= count_q[e] + CountW'(rob_alloc_i[e]) - CountW'(release_en[e]);
        for (int s = 0; s < Depth; s++) begin
          if (wr_valid_i[e] && (32'(wr_rec_i[e].tag) == s)) begin
            full_q[e][s] <= 1'b1;
          end else if (release_en[e] && (32'(release_ptr_q[e]) == s)) begin
            full_q[e][s] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (rob_alloc_i[e]) begin
        start_q[e][alloc_ptr_q[e]] <= now_q;
      end
    end
  end

  // DISPATCH-ORDER LIST
  logic [ListCountW-1:0] list_count;
  logic list_empty;
  logic alloc_any;
  logic [EngineW-1:0] alloc_engine;
  logic [EngineW-1:0] head_engine;
  logic head_ready;
  logic issue;

  always_comb begin
    alloc_any = 1'b0;
    alloc_engine = '0;
    for (int e = 0; e < Engines; e++) begin
      if (rob_alloc_i[e]) begin
        alloc_any = 1'b1;
        alloc_engine = EngineW'(e);
      end
    end
  end

  // Every allocation has a bank slot, so the list never fills.
  pra_fifo #(
      .data_t(logic [EngineW-1:0]),
      .Depth (ListDepth)
  ) u_list (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (alloc_any),
      .data_i (alloc_engine),
      .pop_i  (issue),
      .data_o (head_engine),
      .empty_o(list_empty),
      .full_o (),
      .level_o(list_count)
  );

  assign head_ready = !list_empty && full_q[head_engine][release_ptr_q[head_engine]];

  // WRITE STAGE
  // The banks are written one cycle after the port, from flops that can be
  // placed beside the macros. Driven straight from the ports, the macro data
  // pins failed hold after the clock tree.
  logic [Engines-1:0] write_valid_q;
  logic [Engines-1:0][BankAddrW-1:0] write_slot_q;
  rec_t [Engines-1:0] write_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= '0;
      write_slot_q  <= '0;
    end else begin
      write_valid_q <= wr_valid_i;
      for (int e = 0; e < Engines; e++) begin
        write_slot_q[e] <= wr_rec_i[e].tag[BankAddrW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    write_rec_q <= wr_rec_i;
  end

  // BANKS
  rec_t [Engines-1:0] bank_rdata;

  for (genvar e = 0; e < Engines; e++) begin : gen_bank
    assign release_en[e] = issue && (head_engine == EngineW'(e));

    pra_ram_1r1w #(
        .Depth (Depth),
        .data_t(rec_t)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write_valid_q[e]),
        .waddr_i(write_slot_q[e]),
        .wdata_i(write_rec_q[e]),
        .re_i   (release_en[e]),
        .raddr_i(release_ptr_q[e][BankAddrW-1:0]),
        .rdata_o(bank_rdata[e])
    );
  end

  // WRITE FORWARDING
  // The full bit is set from the port, so the head can be read in the cycle
  // its record is still in the write stage. The bank then returns the old
  // word, and the record is taken from the stage instead.
  logic forward_q;
  rec_t forward_rec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= issue && write_valid_q[head_engine]
          && (write_slot_q[head_engine] == release_ptr_q[head_engine][BankAddrW-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    forward_rec_q <= write_rec_q[head_engine];
  end

  // OUTPUT BUFFER
  // Three entries let a read be issued every cycle without a path from
  // out_ready_i to the bank read enables.
  logic [OutCountW-1:0] out_count;
  logic out_empty;
  logic read_pending_q;
  logic [EngineW-1:0] read_engine_q;
  logic out_pop;
  rec_t read_rec;

  assign issue   = head_ready && (32'(out_count) + 32'(read_pending_q) < OutDepth);
  assign out_pop = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
      read_engine_q  <= '0;
    end else begin
      read_pending_q <= issue;
      if (issue) begin
        read_engine_q <= head_engine;
      end
    end
  end

  assign read_rec = forward_q ? forward_rec_q : bank_rdata[read_engine_q];

  pra_fifo #(
      .data_t(rec_t),
      .Depth (OutDepth)
  ) u_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_pending_q),
      .data_i (read_rec),
      .pop_i  (out_pop),
      .data_o (out_rec_o),
      .empty_o(out_empty),
      .full_o (),
      .level_o(out_count)
  );

  assign out_valid_o = !out_empty;

  // HIGH-WATER MARK
  logic [ListCountW-1:0] high_water_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_water_q <= '0;
    end else if (list_count > high_water_q) begin
      high_water_q <= list_count;
    end
  end

  assign high_water_o = high_water_q;

  // LATENCY CHECK
  // Write cycle: latency and bound terms. Next cycle: product. Then compare.
  logic [Engines-1:0] check_valid_q;
  logic [Engines-1:0][31:0] latency_q;
  logic [Engines-1:0][4:0] passes_q;
  logic [Engines-1:0][12:0] attempt_cycles_q;
  logic [Engines-1:0][7:0] llr_cycles_q;
  logic [Engines-1:0] bound_valid_q;
  logic [Engines-1:0][31:0] bound_latency_q;
  logic [Engines-1:0][31:0] bound_q;
  logic [Engines-1:0] late_d;
  logic late_q;
  logic [31:0] max_latency_q;
  logic [31:0] max_latency_d;

  for (genvar e = 0; e < Engines; e++) begin : gen_check
    logic [3:0] groups;  // ceil(K / 8)
    assign groups = 4'((32'(wr_info_i[e].k) + 32'd7) >> 3);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        check_valid_q[e] <= 1'b0;
        bound_valid_q[e] <= 1'b0;
      end else begin
        check_valid_q[e] <= wr_valid_i[e];
        bound_valid_q[e] <= check_valid_q[e];
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_valid_i[e]) begin
        latency_q[e] <= now_q - start_q[e][wr_rec_i[e].tag];
        passes_q[e] <= 5'(wr_info_i[e].n_layers) + 5'(wr_info_i[e].attempts);
        attempt_cycles_q[e] <= (13'(groups) << 9) + (13'(groups) << 6)
            + 13'(wr_info_i[e].k) + 13'(wr_info_i[e].segments) + 13'd128;
        llr_cycles_q[e] <= 8'(wr_info_i[e].k) + 8'd64;
      end
      if (check_valid_q[e]) begin
        bound_latency_q[e] <= latency_q[e];
        bound_q[e] <= 32'(passes_q[e]) * 32'(attempt_cycles_q[e]) + 32'(llr_cycles_q[e])
            + WaitCycles;
      end
    end

    assign late_d[e] = bound_valid_q[e] && (bound_latency_q[e] > bound_q[e]);
  end

  always_comb begin
    max_latency_d = max_latency_q;
    for (int e = 0; e < Engines; e++) begin
      if (check_valid_q[e] && (latency_q[e] > max_latency_d)) begin
        max_latency_d = latency_q[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
      max_latency_q <= '0;
    end else begin
      late_q <= |late_d;
      max_latency_q <= max_latency_d;
    end
  end

  assign late_o = late_q;
  assign max_latency_o = max_latency_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic sva_off;
  assign sva_off = !rst_ni;

  // Dispatch serial numbers, kept for the ordering check only
  logic [Engines-1:0][Depth-1:0][31:0] serial_q;
  logic [31:0] alloc_serial_q;
  logic [31:0] release_serial_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_serial_q   <= '0;
      release_serial_q <= '0;
    end else begin
      alloc_serial_q   <= alloc_serial_q + 32'(alloc_any);
      release_serial_q <= release_serial_q + 32'(issue);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < Engines; e++) begin
      if (rob_alloc_i[e]) begin
        serial_q[e][alloc_ptr_q[e]] <= alloc_serial_q;
      end
    end
  end

  function automatic logic reserved(int unsigned e, logic [TagW-1:0] slot);
    int unsigned offset;
    offset = (32'(slot) + Depth - 32'(release_ptr_q[e])) % Depth;
    return offset < 32'(count_q[e]);
  endfunction

  one_alloc_a :
  assert property (@(posedge clk_i) disable iff (sva_off) $onehot0(rob_alloc_i))
  else $error("pra_rob: more than one allocation in a cycle");

  release_order_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      issue |-> (serial_q[head_engine][release_ptr_q[head_engine]] == release_serial_q))
  else $error("pra_rob: release out of dispatch order");

  out_stable_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_rec_o
  ))
  else $error("pra_rob: output changed while stalled");

  latency_a :
  assert property (@(posedge clk_i) disable iff (sva_off)~|late_d)
  else $error("pra_rob: latency bound broken");

  for (genvar e = 0; e < Engines; e++) begin : gen_bank_assert
    alloc_free_a :
    assert property (@(posedge clk_i) disable iff (sva_off) rob_alloc_i[e] |-> rob_free_o[e])
    else $error("pra_rob: allocation in full bank %0d", e);

    write_reserved_a :
    assert property (@(posedge clk_i) disable iff (sva_off) wr_valid_i[e] |-> reserved(
        e, wr_rec_i[e].tag
    ) && !full_q[e][wr_rec_i[e].tag])
    else $error("pra_rob: write of engine %0d into slot %0d not reserved", e, wr_rec_i[e].tag);

    stage_full_a :
    assert property (@(posedge clk_i) disable iff (sva_off)
        write_valid_q[e] |-> full_q[e][write_slot_q[e]])
    else $error("pra_rob: bank %0d written into slot %0d that is not full", e, write_slot_q[e]);
  end

  head_issue_a :
  assert property (@(posedge clk_i) disable iff (sva_off)
      head_ready && !issue && out_ready_i |=> issue || !out_ready_i)
  else $error("pra_rob: written head not issued");

`endif

endmodule
