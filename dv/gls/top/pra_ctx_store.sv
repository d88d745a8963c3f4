// Context store taken from its netlist, with the request array packed.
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


  // Element 0 of the request array is taken as the top of the netlist
  // vector, the order of a bit-stream cast.
  logic [NumReq*$bits(req_t)-1:0] req_flat;

  always_comb begin
    for (int index = 0; index < NumReq; index++) begin
      req_flat[(NumReq-1-index)*$bits(req_t)+:$bits(req_t)] = req_i[index];
    end
  end

  pra_ctx_store_netlist u_netlist (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (enable_i),
      .load_valid_i   (load_valid_i),
      .load_grp_i     (load_grp_i),
      .load_l_i       (load_l_i),
      .load_count_i   (load_count_i),
      .load_ready_o   (load_ready_o),
      .load_slot_o    (load_slot_o),
      .stall_o        (stall_o),
      .release_valid_i(release_valid_i),
      .release_slot_i (release_slot_i),
      .req_valid_i    (req_valid_i),
      .req_i          (req_flat),
      .req_ready_o    (req_ready_o),
      .rsp_valid_o    (rsp_valid_o),
      .rsp_o          (rsp_o)
  );

endmodule
