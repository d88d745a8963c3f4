// Context slots with reference counts and one arbitrated read port.
module pra_ctx_store #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type grp_t = pra_pkg::pra_ctx_grp_t,
    parameter type req_t = pra_pkg::pra_ctx_req_t,
    parameter type rsp_t = pra_pkg::pra_ctx_rsp_t,
    localparam int unsigned NumEngines = Cfg.num_engines,
    localparam int unsigned NumReq = Cfg.num_engines * 5,
    localparam int unsigned Slots = Cfg.ctx_slots,
    localparam int unsigned SlotW = pra_pkg::SlotW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i, // low in the first cycle after reset

    // Load
    input  logic                                                                  load_valid_i,
    input  grp_t                                                                  load_grp_i,
    input  pra_pkg::pra_cplx_l_t [pra_pkg::MaxLayers-1:0][pra_pkg::MaxLayers-1:0] load_l_i,
    input  logic                 [   pra_pkg::ReCntW-1:0]                         load_count_i,
    output logic                                                                  load_ready_o,
    output logic                 [             SlotW-1:0]                         load_slot_o,
    output logic                                                                  stall_o,

    // Releases
    input logic [NumEngines-1:0]            release_valid_i,
    input logic [NumEngines-1:0][SlotW-1:0] release_slot_i,

    // Read port
    input  logic [NumReq-1:0] req_valid_i,
    input  req_t              req_i      [NumReq],
    output logic [NumReq-1:0] req_ready_o,
    output logic [NumReq-1:0] rsp_valid_o,
    output rsp_t              rsp_o
);

  import pra_pkg::*;

  localparam int unsigned Layers = Cfg.max_layers;
  localparam int unsigned RowAddrW = $clog2(Slots * Layers);
  localparam int unsigned ReqIdxW = $clog2(NumReq);

  typedef struct packed {
    pra_cplx_l_t [MaxLayers-1:0] row;
    pra_qam_e                    qam;
  } row_word_t;

  // SLOT STATE
  logic [ReCntW-1:0] count_q     [Slots];
  grp_t              grp_q       [Slots];
  logic [ Slots-1:0] slot_free;
  logic              any_free;
  logic [ SlotW-1:0] lowest_free;

  always_comb begin
    any_free    = 1'b0;
    lowest_free = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      slot_free[slot] = (count_q[slot] == '0);
      if (slot_free[slot]) begin
        any_free    = 1'b1;
        lowest_free = SlotW'(slot);
      end
    end
  end

  // LOAD SEQUENCE
  // The slot is picked in the first row cycle and held, because releases can
  // free a lower slot while the rows are written.
  logic                      loading_q;
  logic      [    SlotW-1:0] load_slot_q;
  logic      [LayerIdxW-1:0] load_depth_q;
  logic                      load_start;
  logic                      load_row;
  logic      [    SlotW-1:0] row_slot;
  logic      [LayerIdxW-1:0] row_depth;
  logic                      load_last;
  row_word_t                 row_wdata;

  assign load_start = enable_i && load_valid_i && !loading_q && any_free;
  assign load_row = load_start || loading_q;
  assign row_slot = loading_q ? load_slot_q : lowest_free;
  assign row_depth = loading_q ? load_depth_q : '0;
  assign load_last = load_row && (32'(row_depth) + 1 >= 32'(load_grp_i.job.n_layers));
  assign load_ready_o = load_last;
  assign load_slot_o = row_slot;
  assign stall_o = enable_i && load_valid_i && !loading_q && !any_free;

  always_comb begin
    row_wdata.qam = load_grp_i.job.qam[load_grp_i.perm[row_depth]];
    for (int col = 0; col < MaxLayers; col++) begin
      row_wdata.row[col] = (col <= int'(row_depth)) ? load_l_i[row_depth][col] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_q    <= 1'b0;
      load_slot_q  <= '0;
      load_depth_q <= '0;
    end else if (load_row) begin
      loading_q    <= !load_last;
      load_slot_q  <= row_slot;
      load_depth_q <= row_depth + 1'b1;
    end
  end

  // REFERENCE COUNTS
  logic [ReCntW-1:0] releases[Slots];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      releases[slot] = '0;
      for (int engine = 0; engine < NumEngines; engine++) begin
        if (enable_i && release_valid_i[engine] && (32'(release_slot_i[engine]) == slot)) begin
          releases[slot] = releases[slot] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        count_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (load_last && (32'(row_slot) == slot)) begin
          count_q[slot] <= load_count_i;
        end else if (releases[slot] > count_q[slot]) begin
          count_q[slot] <= '0;
        end else begin
          count_q[slot] <= count_q[slot] - releases[slot];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_last) begin
      grp_q[row_slot] <= load_grp_i;
    end
  end

  // READ ARBITER
  logic               grant_valid;
  logic [ReqIdxW-1:0] grant_idx;

  pra_whiten_rr_arb #(
      .N(NumReq)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (enable_i ? req_valid_i : '0),
      .advance_i    (1'b1),
      .grant_valid_o(grant_valid),
      .grant_idx_o  (grant_idx)
  );

  always_comb begin
    req_ready_o = '0;
    req_ready_o[grant_idx] = grant_valid;
  end

  // ROW MEMORY
  logic      [RowAddrW-1:0] row_waddr;
  logic      [RowAddrW-1:0] row_raddr;
  row_word_t                row_rdata;

  assign row_waddr = RowAddrW'(32'(row_slot) * Layers + 32'(row_depth));
  assign row_raddr = RowAddrW'(32'(req_i[grant_idx].slot) * Layers + 32'(req_i[grant_idx].depth));

  pra_ram_1r1w #(
      .Depth (Slots * Layers),
      .data_t(row_word_t)
  ) u_rows (
      .clk_i  (clk_i),
      .we_i   (load_row),
      .waddr_i(row_waddr),
      .wdata_i(row_wdata),
      .re_i   (grant_valid),
      .raddr_i(row_raddr),
      .rdata_o(row_rdata)
  );

  // RESPONSE PIPELINE
  // The scalars are picked in the cycle after the grant. A load writes them
  // no earlier than the end of that cycle, so the response still shows the
  // slot as it was at the grant.
  logic [NumReq-1:0] read_valid_q;
  logic [ SlotW-1:0] read_slot_q;
  logic [NumReq-1:0] rsp_valid_q;
  rsp_t              rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
      rsp_valid_q  <= '0;
    end else begin
      read_valid_q <= req_ready_o;
      rsp_valid_q  <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      read_slot_q <= req_i[grant_idx].slot;
    end
    if (|read_valid_q) begin
      rsp_q.grp <= grp_q[read_slot_q];
      rsp_q.row <= row_rdata.row;
      rsp_q.qam <= row_rdata.qam;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  for (genvar engine = 0; engine < NumEngines; engine++) begin : gen_release_checks
    release_of_free_slot_a :
    assert property (@(posedge clk_i) disable iff (in_reset)
        enable_i && release_valid_i[engine] |-> count_q[release_slot_i[engine]] != '0)
    else $error("pra_ctx_store: engine %0d released free slot %0d", engine, release_slot_i[engine]);
  end

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot_checks
    count_underflow_a :
    assert property (@(posedge clk_i) disable iff (in_reset) releases[slot] <= count_q[slot])
    else $error("pra_ctx_store: slot %0d count %0d underflows", slot, count_q[slot]);
  end

  rsp_latency_a :
  assert property (@(posedge clk_i) disable iff (in_reset) 1'b1 |-> ##2 rsp_valid_o == $past(
      req_ready_o, 2
  ))
  else $error("pra_ctx_store: response not two cycles after its grant");

  load_into_free_slot_a :
  assert property (@(posedge clk_i) disable iff (in_reset) load_row |-> slot_free[row_slot]);

  load_count_nonzero_a :
  assert property (@(posedge clk_i) disable iff (in_reset) load_last |-> load_count_i != '0);

  load_held_a :
  assert property (@(posedge clk_i) disable iff (in_reset) loading_q |-> load_valid_i && $stable(
      load_grp_i
  ) && $stable(
      load_l_i
  ) && $stable(
      load_count_i
  ));

  read_of_free_slot_a :
  assert property (@(posedge clk_i) disable iff (in_reset)
      grant_valid |-> !slot_free[req_i[grant_idx].slot])
  else $error("pra_ctx_store: read of free slot %0d", req_i[grant_idx].slot);

  one_grant_a :
  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(req_ready_o));
`endif

endmodule
