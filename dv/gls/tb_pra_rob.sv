// Gate-level reset and traffic test of the reorder buffer netlist.
`timescale 1ns / 10ps
module tb_pra_rob;

  localparam int unsigned Engines = 4;
  localparam int unsigned Depth = 16;
  localparam int unsigned Bytes = 64;

  // Icarus does not read pra_pkg (it has named assignment patterns), so the
  // two layouts are restated here and checked against the port widths.
  typedef struct packed {
    logic [Bytes-1:0][7:0] llr;
    logic [6:0]            n_bits;
    logic [3:0]            tag;
    logic [3:0]            seq;
    logic [3:0]            re;
    logic                  last;
  } rec_t;

  typedef struct packed {
    logic [6:0] k;
    logic [4:0] segments;
    logic [3:0] n_layers;
    logic [4:0] attempts;
  } info_t;

  `include "gls_bench.svh"

  // DUT
  logic  [Engines-1:0]      rob_free;
  logic  [Engines-1:0][3:0] rob_tag;
  logic  [Engines-1:0]      rob_alloc;
  logic  [Engines-1:0]      wr_valid;
  rec_t  [Engines-1:0]      wr_rec;
  info_t [Engines-1:0]      wr_info;
  logic                     out_valid;
  rec_t                     out_rec;
  logic                     out_ready;
  logic  [        6:0]      high_water;
  logic  [       31:0]      max_latency;
  logic                     late;

  pra_rob dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rob_free_o   (rob_free),
      .rob_tag_o    (rob_tag),
      .rob_alloc_i  (rob_alloc),
      .wr_valid_i   (wr_valid),
      .wr_rec_i     (wr_rec),
      .wr_info_i    (wr_info),
      .out_valid_o  (out_valid),
      .out_rec_o    (out_rec),
      .out_ready_i  (out_ready),
      .high_water_o (high_water),
      .max_latency_o(max_latency),
      .late_o       (late)
  );

  task automatic drive_idle();
    rob_alloc = '0;
    wr_valid  = '0;
    wr_rec    = `GLS_PAYLOAD;
    wr_info   = `GLS_PAYLOAD;
    out_ready = 1'b0;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(rob_free)
      `GLS_KNOWN(rob_tag)
      `GLS_KNOWN(out_valid)
      `GLS_KNOWN(high_water)
      `GLS_KNOWN(max_latency)
      `GLS_KNOWN(late)
    end
    if (check_quiet) begin
      `GLS_LOW(rob_free)
      `GLS_LOW(out_valid)
    end
  end

  // EXPECTED ORDER
  // Two engines and 16 slots of engine 3 are reserved before the first read.
  // The later reservation of engine 3 comes after three reads.
  localparam int unsigned ExpectedHighWater = 18;

  rec_t expected[64];
  int unsigned slot_serial[Engines][Depth];
  int unsigned alloc_cycle[Engines][Depth];
  int unsigned order[$];
  int unsigned alloc_pointer[Engines];
  int unsigned allocations = 0;
  int unsigned latency_peak = 0;
  int unsigned taken = 0;
  int unsigned first_valid_cycle = 0;

  function automatic rec_t make_record(int unsigned engine, int unsigned tag, int unsigned serial);
    rec_t record;
    logic [Bytes*8-1:0] llr;
    for (int n = 0; n < Bytes; n++) begin
      llr[n*8+:8] = 8'((serial * 37 + n * 11 + engine) & 8'hff);
    end
    record = '0;
    record.llr = llr;
    record.n_bits = 7'(8 + serial % 57);
    record.tag = 4'(tag);
    record.seq = 4'(serial);
    record.re = 4'(serial + 5);
    record.last = serial[0];
    return record;
  endfunction

  // Allocations and writes are driven 1 ns after an edge and last one cycle.
  task automatic allocate(int unsigned engine);
    int unsigned tag;
    tag = alloc_pointer[engine];
    if (rob_free[engine] !== 1'b1) begin
      gls_fail($sformatf("rob_free_o[%0d] low at an allocation", engine));
    end
    if (rob_tag[engine] !== 4'(tag)) begin
      gls_fail($sformatf("rob_tag_o[%0d] is %0d, expected %0d", engine, rob_tag[engine], tag));
    end
    rob_alloc[engine] = 1'b1;
    alloc_cycle[engine][tag] = cycle;
    slot_serial[engine][tag] = allocations;
    order.push_back(allocations);
    allocations++;
    alloc_pointer[engine] = (tag + 1) % Depth;
  endtask

  task automatic write(int unsigned engine, int unsigned tag, int unsigned serial);
    info_t info;
    info.k = 7'd32;
    info.segments = 5'd16;
    info.n_layers = 4'd4;
    info.attempts = 5'd0;
    wr_valid[engine] = 1'b1;
    wr_rec[engine] = make_record(engine, tag, serial);
    wr_info[engine] = info;
    expected[slot_serial[engine][tag]] = wr_rec[engine];
    if (cycle - alloc_cycle[engine][tag] > latency_peak) begin
      latency_peak = cycle - alloc_cycle[engine][tag];
    end
  endtask

  task automatic step();
    @(posedge clk_i);
    #1;
    rob_alloc = '0;
    wr_valid  = '0;
  endtask

  // OUTPUT CHECK
  // Outputs are sampled at the falling edge, and a transfer takes place at
  // the next rising edge.
  rec_t held;
  bit   held_valid = 1'b0;

  always @(negedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      held_valid = 1'b0;
    end else if (check_known) begin
      if (held_valid && (out_valid !== 1'b1 || out_rec !== held)) begin
        gls_fail("record changed or withdrawn while out_ready_i was low");
      end
      held_valid = out_valid === 1'b1 && out_ready !== 1'b1;
      held = out_rec;
      if (out_valid === 1'b1 && first_valid_cycle == 0) begin
        first_valid_cycle = cycle;
      end
      if (out_valid === 1'b1 && out_ready === 1'b1) begin
        if (order.size() == 0) begin
          gls_fail("record with no reserved slot");
        end else begin
          int unsigned serial;
          rec_t want;
          serial = order.pop_front();
          want   = expected[serial];
          if (out_rec !== want) begin
            gls_fail($sformatf(
                     "record %0d: expected tag %0d seq %0d, got tag %0d seq %0d",
                     taken,
                     want.tag,
                     want.seq,
                     out_rec.tag,
                     out_rec.seq
                     ));
          end
          taken++;
        end
      end
    end
  end

  // STIMULUS
  int unsigned head_write_cycle;

  initial begin
    if ($bits(rec_t) != 532 || $bits(info_t) != 21) begin
      $display("ERROR: record or info layout does not match the ports");
      $finish;
    end
    gls_reset();
    gls_idle(IdleCycles);

    if (rob_free !== 4'hf || rob_tag !== '0 || out_valid !== 1'b0 || high_water !== '0 ||
        max_latency !== '0 || late !== 1'b0) begin
      gls_fail($sformatf(
               "after reset: free %b tags %h valid %b high water %0d latency %0d",
               rob_free,
               rob_tag,
               out_valid,
               high_water,
               max_latency
               ));
    end

    // Four vectors on three engines, written in reverse order. Nothing may
    // leave before the head slot (engine 0, slot 0) is written.
    #1;
    out_ready = 1'b1;
    allocate(0);
    step();
    allocate(1);
    step();
    allocate(0);
    step();
    allocate(2);
    step();
    write(2, 0, 3);
    step();
    write(0, 1, 2);
    step();
    write(1, 0, 1);
    step();
    step();
    step();
    if (out_valid !== 1'b0 || taken != 0) begin
      gls_fail("a record left before the head slot was written");
    end
    head_write_cycle = cycle;
    write(0, 0, 0);
    step();
    repeat (10) step();
    if (first_valid_cycle != head_write_cycle + 3) begin
      gls_fail($sformatf(
               "head written in cycle %0d, first offered in %0d, expected %0d",
               head_write_cycle,
               first_valid_cycle,
               head_write_cycle + 3
               ));
    end
    if (taken != 4) gls_fail($sformatf("%0d of 4 records left", taken));

    // A full bank with the output stalled
    out_ready = 1'b0;
    allocate(1);
    step();
    allocate(1);
    step();
    for (int n = 0; n < Depth; n++) begin
      allocate(3);
      step();
    end
    step();
    if (rob_free[3] !== 1'b0) gls_fail("rob_free_o[3] high with all 16 slots reserved");
    for (int n = Depth - 1; n >= 0; n--) begin
      write(3, n, 10 + n);
      if (n == 7) write(1, 2, 9);
      if (n == 0) write(1, 1, 8);
      step();
    end
    repeat (10) step();

    // Three records sit in the output buffer, so slot 0 of engine 3 is free
    if (out_valid !== 1'b1 || out_rec !== expected[order[0]]) begin
      gls_fail("first record of the stalled run not offered");
    end
    if (rob_free[3] !== 1'b1 || rob_tag[3] !== 4'd0) begin
      gls_fail(
          $sformatf(
          "engine 3 after three reads: free %b tag %0d, expected 1 and 0", rob_free[3], rob_tag[3]
          ));
    end
    allocate(3);
    step();
    write(3, 0, 30);
    step();

    // Release the output with a fixed stall pattern
    for (int n = 0; n < 60; n++) begin
      out_ready = (n % 3) != 1;
      step();
    end
    out_ready = 1'b1;
    repeat (10) step();

    if (taken != 23) gls_fail($sformatf("%0d of 23 records left", taken));
    if (order.size() != 0) gls_fail("reserved slots still in the list");
    if (rob_free !== 4'hf || out_valid !== 1'b0) begin
      gls_fail($sformatf("after the drain: free %b valid %b", rob_free, out_valid));
    end
    if (high_water !== 7'(ExpectedHighWater)) begin
      gls_fail($sformatf("high_water_o %0d, expected %0d", high_water, ExpectedHighWater));
    end
    if (max_latency !== latency_peak) begin
      gls_fail($sformatf("max_latency_o %0d, expected %0d", max_latency, latency_peak));
    end
    if (late !== 1'b0) gls_fail("late_o set");
    $display("records %0d, high water %0d, largest latency %0d", taken, high_water, max_latency);

    // Reset with two slots reserved, one of them written, and the output
    // stalled. Every slot and figure must be cleared, and a reservation in
    // the second cycle after reset must work.
    begin
      int unsigned tag;
      out_ready = 1'b0;
      allocate(0);
      step();
      tag = alloc_pointer[1];
      allocate(1);
      step();
      write(1, tag, 40);
      step();
      gls_reset_mid();
      order.delete();
      for (int engine = 0; engine < Engines; engine++) alloc_pointer[engine] = 0;
      latency_peak = 0;
      if (rob_free !== 4'hf || rob_tag !== '0 || out_valid !== 1'b0 || high_water !== '0 ||
          max_latency !== '0) begin
        gls_fail($sformatf(
                 "after the reset: free %b tags %h valid %b high water %0d latency %0d",
                 rob_free,
                 rob_tag,
                 out_valid,
                 high_water,
                 max_latency
                 ));
      end
      taken = 0;
      allocate(2);
      step();
      write(2, 0, 41);
      step();
      out_ready = 1'b1;
      repeat (10) step();
      if (taken != 1 || order.size() != 0) gls_fail("the record after the reset did not leave");
      if (high_water !== 7'd1 || max_latency !== latency_peak) begin
        gls_fail($sformatf(
                 "after the reset: high water %0d latency %0d, expected 1 and %0d",
                 high_water,
                 max_latency,
                 latency_peak
                 ));
      end
    end
    gls_finish("pra_rob");
  end

endmodule
