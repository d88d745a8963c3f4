// Field check of a job before it may enter the pipeline.
module pra_job_check #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter bit HasPrecoder = 1'b0,
    parameter type job_t = pra_pkg::pra_job_t,
    localparam int unsigned QamCodeW = 3,
    localparam int unsigned CauseW = 4
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the limited fields are read, the rest pass through the job.
    input  job_t                                        job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [pra_pkg::MaxLayers-1:0][QamCodeW-1:0] qam_code_i,  // raw codes
    output logic                                        refused_o,
    output logic [            CauseW-1:0]               cause_o
);

  import pra_pkg::*;

  // CAUSE CODES
  localparam logic [CauseW-1:0] CauseNone = 4'd0;
  localparam logic [CauseW-1:0] CauseRx = 4'd1;
  localparam logic [CauseW-1:0] CauseLayers = 4'd2;
  localparam logic [CauseW-1:0] CauseK = 4'd3;
  localparam logic [CauseW-1:0] CauseSegments = 4'd4;
  localparam logic [CauseW-1:0] CauseGroupSize = 4'd5;
  localparam logic [CauseW-1:0] CauseAlpha = 4'd6;
  localparam logic [CauseW-1:0] CauseN0 = 4'd7;
  localparam logic [CauseW-1:0] CauseQam = 4'd8;
  localparam logic [CauseW-1:0] CauseDownlink = 4'd9;

  localparam int unsigned MaxQamCode = 3;

  // FIELD CHECKS
  logic bad_rx;
  logic bad_layers;
  logic bad_k;
  logic bad_segments;
  logic bad_group_size;
  logic bad_qam;
  logic bad_downlink;

  assign bad_rx = (job_i.n_rx == '0) || (32'(job_i.n_rx) > Cfg.max_rx);
  assign bad_layers = (job_i.n_layers == '0) || (32'(job_i.n_layers) > Cfg.max_layers) ||
      (RxW'(job_i.n_layers) > job_i.n_rx);
  assign bad_k = (job_i.k == '0) || (32'(job_i.k) > Cfg.max_k);
  assign bad_segments = (job_i.segments == '0) || (32'(job_i.segments) > Cfg.max_segments);
  assign bad_group_size = (job_i.group_size == '0) || (32'(job_i.group_size) > MaxGroupSize);
  assign bad_downlink = job_i.downlink && !HasPrecoder;

  // Layers at or above n_layers carry no data, so their codes are ignored.
  always_comb begin
    bad_qam = 1'b0;
    for (int j = 0; j < MaxLayers; j++) begin
      if ((32'(j) < 32'(job_i.n_layers)) && (32'(qam_code_i[j]) > MaxQamCode)) begin
        bad_qam = 1'b1;
      end
    end
  end

  // FIRST CAUSE
  always_comb begin
    if (bad_rx) begin
      cause_o = CauseRx;
    end else if (bad_layers) begin
      cause_o = CauseLayers;
    end else if (bad_k) begin
      cause_o = CauseK;
    end else if (bad_segments) begin
      cause_o = CauseSegments;
    end else if (bad_group_size) begin
      cause_o = CauseGroupSize;
    end else if (job_i.alpha == '0) begin
      cause_o = CauseAlpha;
    end else if (job_i.n0 == '0) begin
      cause_o = CauseN0;
    end else if (bad_qam) begin
      cause_o = CauseQam;
    end else if (bad_downlink) begin
      cause_o = CauseDownlink;
    end else begin
      cause_o = CauseNone;
    end
  end

  assign refused_o = (cause_o != CauseNone);

endmodule
