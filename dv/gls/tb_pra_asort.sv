// Gate-level reset and placement test of the sorter netlist.
`timescale 1ns / 10ps
module tb_pra_asort;

  // Icarus does not read pra_pkg, so these layouts are restated here and
  // checked against the port widths.
  typedef struct packed {
    logic [23:0] metric;
    logic [63:0] sym;
  } path_t;

  typedef struct packed {
    logic [1:0]  vid;
    logic        nearest;
    logic [23:0] radius;
    logic [23:0] seg_step;
    logic [4:0]  segments;
  } sort_cfg_t;

  typedef struct packed {
    path_t      path;
    logic [1:0] vid;
    logic       eoa;
  } child_t;

  `include "gls_bench.svh"

  // DUT
  logic cfg_valid;
  logic cfg_ready;
  sort_cfg_t cfg;
  logic child_valid;
  logic child_ready;
  child_t child;
  logic close_valid;
  logic [1:0] close_vid;
  logic [1:0][1:0] bank_owner;
  logic [1:0] bank_owned;
  logic [1:0] bank_open;
  logic [1:0] bank_readable;
  logic [1:0][4:0] bank_segments;
  logic [1:0][15:0][6:0] seg_count;
  logic [1:0] rd_req;
  logic [1:0] rd_bank;
  logic [1:0][3:0] rd_seg;
  logic [1:0][5:0] rd_index;
  path_t [1:0] rd_data;
  logic [1:0] release_valid;
  logic [1:0] release_bank;
  logic drop;
  logic nearest_valid;
  logic [1:0] nearest_vid;
  logic [23:0] nearest_radius;
  logic [23:0] nearest_step;

  pra_asort dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_valid_i     (cfg_valid),
      .cfg_ready_o     (cfg_ready),
      .cfg_i           (cfg),
      .child_valid_i   (child_valid),
      .child_ready_o   (child_ready),
      .child_i         (child),
      .close_valid_i   (close_valid),
      .close_vid_i     (close_vid),
      .bank_owner_o    (bank_owner),
      .bank_owned_o    (bank_owned),
      .bank_open_o     (bank_open),
      .bank_readable_o (bank_readable),
      .bank_segments_o (bank_segments),
      .seg_count_o     (seg_count),
      .rd_req_i        (rd_req),
      .rd_bank_i       (rd_bank),
      .rd_seg_i        (rd_seg),
      .rd_index_i      (rd_index),
      .rd_data_o       (rd_data),
      .release_valid_i (release_valid),
      .release_bank_i  (release_bank),
      .drop_o          (drop),
      .nearest_valid_o (nearest_valid),
      .nearest_vid_o   (nearest_vid),
      .nearest_radius_o(nearest_radius),
      .nearest_step_o  (nearest_step)
  );

  task automatic drive_idle();
    cfg_valid = 1'b0;
    cfg = `GLS_PAYLOAD;
    child_valid = 1'b0;
    child = `GLS_PAYLOAD;
    close_valid = 1'b0;
    close_vid = `GLS_PAYLOAD;
    rd_req = '0;
    rd_bank = `GLS_PAYLOAD;
    rd_seg = `GLS_PAYLOAD;
    rd_index = `GLS_PAYLOAD;
    release_valid = '0;
    release_bank = `GLS_PAYLOAD;
  endtask

  // CONTROL OUTPUTS
  always @(negedge clk_i) begin
    if (check_known) begin
      `GLS_KNOWN(cfg_ready)
      `GLS_KNOWN(child_ready)
      `GLS_KNOWN(bank_owner)
      `GLS_KNOWN(bank_owned)
      `GLS_KNOWN(bank_open)
      `GLS_KNOWN(bank_readable)
      `GLS_KNOWN(bank_segments)
      `GLS_KNOWN(seg_count)
      `GLS_KNOWN(drop)
      `GLS_KNOWN(nearest_valid)
    end
    if (check_quiet) begin
      `GLS_LOW(cfg_ready)
      `GLS_LOW(child_ready)
    end
  end

  // STIMULUS
  // One context with two segments (threshold 500, radius 1000). Each child is
  // offered until child_ready_o is seen high at a falling edge.
  localparam int unsigned Children = 5;
  int unsigned metrics[Children];

  int unsigned drops = 0;
  int unsigned read_errors = 0;

  always @(negedge clk_i) begin
    if (check_known && drop === 1'b1) drops++;
  end

  function automatic path_t make_path(int unsigned metric);
    path_t path;
    path.metric = 24'(metric);
    path.sym = {8{8'(metric / 100)}};
    return path;
  endfunction

  task automatic send_child(path_t path, bit end_of_attempt);
    child_valid = 1'b1;
    child.path  = path;
    child.vid   = 2'd0;
    child.eoa   = end_of_attempt;
    do @(negedge clk_i); while (child_ready !== 1'b1);
    @(posedge clk_i);
    #1 child_valid = 1'b0;
  endtask

  // Port 0 reads a word, and the data must appear one cycle later and hold
  task automatic read_word(int unsigned port, int unsigned segment, int unsigned index,
                           path_t expected);
    path_t seen;
    rd_req[port]   = 1'b1;
    rd_bank[port]  = 1'b0;
    rd_seg[port]   = 4'(segment);
    rd_index[port] = 6'(index);
    @(posedge clk_i);
    #1 rd_req[port] = 1'b0;
    seen = rd_data[port];
    if (seen !== expected) begin
      gls_fail($sformatf(
               "port %0d segment %0d entry %0d: metric %0d, expected %0d",
               port,
               segment,
               index,
               seen.metric,
               expected.metric
               ));
    end
    repeat (2) @(posedge clk_i);
    #1;
    if (rd_data[port] !== seen) gls_fail($sformatf("port %0d read data did not hold", port));
  endtask

  initial begin
    if ($bits(path_t) != 88 || $bits(sort_cfg_t) != 56 || $bits(child_t) != 91) begin
      $display("ERROR: path, configuration or child layout does not match the ports");
      $finish;
    end
    gls_reset();
    gls_idle(IdleCycles);
    if (bank_owned !== '0 || bank_open !== '0 || bank_readable !== '0 || seg_count !== '0) begin
      gls_fail("a bank is not free after reset");
    end

    // Configuration of context 0, which takes bank 0
    metrics = '{100, 700, 300, 900, 500};
    #1;
    cfg_valid = 1'b1;
    cfg = '0;
    cfg.radius = 24'd1000;
    cfg.seg_step = 24'd500;
    cfg.segments = 5'd2;
    do @(negedge clk_i); while (cfg_ready !== 1'b1);
    @(posedge clk_i);
    #1 cfg_valid = 1'b0;

    for (int n = 0; n < Children; n++) begin
      send_child(make_path(metrics[n]), 1'b0);
    end
    send_child('0, 1'b1);
    close_valid = 1'b1;
    close_vid   = 2'd0;
    @(posedge clk_i);
    #1 close_valid = 1'b0;
    repeat (10) @(posedge clk_i);
    #1;

    // Segment 0 holds 100, 300 and 500 and segment 1 holds 700 and 900
    if (bank_readable !== 2'b01 || bank_owned[0] !== 1'b1 || bank_owner[0] !== 2'd0 ||
        bank_segments[0] !== 5'd2) begin
      gls_fail($sformatf(
               "bank 0 after the close: readable %b owned %b owner %0d segments %0d",
               bank_readable,
               bank_owned,
               bank_owner[0],
               bank_segments[0]
               ));
    end
    if (seg_count[0][0] !== 7'd3 || seg_count[0][1] !== 7'd2 || seg_count[1] !== '0) begin
      gls_fail($sformatf(
               "segment counts %0d and %0d, expected 3 and 2", seg_count[0][0], seg_count[0][1]));
    end
    read_word(0, 0, 0, make_path(100));
    read_word(0, 0, 1, make_path(300));
    read_word(0, 0, 2, make_path(500));
    read_word(0, 1, 0, make_path(700));
    read_word(1, 1, 1, make_path(900));
    read_word(1, 0, 0, make_path(100));

    // Release on port 1 frees the bank
    release_valid[1] = 1'b1;
    release_bank[1]  = 1'b0;
    @(posedge clk_i);
    #1 release_valid[1] = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    if (bank_readable !== '0 || bank_owned !== '0 || seg_count !== '0) begin
      gls_fail($sformatf("after the release: readable %b owned %b", bank_readable, bank_owned));
    end
    if (drops != 0) gls_fail($sformatf("%0d paths dropped", drops));
    gls_finish("pra_asort");
  end

endmodule
