// Shared configuration, job, payload and bus types of the detector.
package pra_pkg;

  // BUILD LIMITS
  // Payload types are sized for the full build. A smaller configuration
  // uses the low part of each array, and synthesis trims the rest.
  localparam int unsigned MaxRx = 64;
  localparam int unsigned MaxLayers = 8;
  localparam int unsigned MaxK = 64;
  localparam int unsigned MaxSegments = 16;
  localparam int unsigned MaxGroupSize = 16;
  localparam int unsigned MaxBits = 64;  // 8 layers of 256-QAM
  localparam int unsigned BankDepth = 64;
  localparam int unsigned MaxEngines = 4;
  localparam int unsigned CtxSlots = 4;
  localparam int unsigned JobQueueDepth = 8;
  localparam int unsigned RobDepth = 16;  // per engine bank

  // NAMED WIDTHS
  localparam int unsigned SeqW = 4;
  localparam int unsigned RxW = $clog2(MaxRx + 1);  // 1..64
  localparam int unsigned LayerW = $clog2(MaxLayers + 1);  // 1..8
  localparam int unsigned LayerIdxW = $clog2(MaxLayers);
  localparam int unsigned KW = $clog2(MaxK + 1);  // 1..64
  localparam int unsigned SegW = $clog2(MaxSegments + 1);  // 1..16
  localparam int unsigned SegIdxW = $clog2(MaxSegments);
  localparam int unsigned ReCntW = $clog2(MaxGroupSize + 1);  // 0..16
  localparam int unsigned ReIdxW = $clog2(MaxGroupSize);
  localparam int unsigned BitCntW = $clog2(MaxBits + 1);
  localparam int unsigned SlotW = $clog2(CtxSlots);
  localparam int unsigned EngineIdxW = $clog2(MaxEngines);
  localparam int unsigned RobIdxW = $clog2(RobDepth);
  localparam int unsigned StageCtxW = 2;  // vector context of a depth stage
  localparam int unsigned AlphaW = 16;  // u8.8
  localparam int unsigned AlphaFracW = 8;
  localparam int unsigned N0W = 32;  // u0.32, sample units squared
  localparam int unsigned GainW = 16;  // u4.12
  localparam int unsigned GainFracW = 12;
  localparam int unsigned SymW = 8;  // 4-bit I index, 4-bit Q index
  localparam int unsigned LlrW = 8;

  // Stream samples, channel taps and precoded outputs: s0.15
  localparam int unsigned SampleW = 16;
  localparam int unsigned StreamLanes = 32;
  localparam int unsigned AntBlockW = $clog2(MaxRx / StreamLanes);

  // Gram matrix handed to the factorization: s1.30, block-scaled
  localparam int unsigned GramW = 32;
  localparam int unsigned GramFracW = 30;
  localparam int unsigned ExpW = 6;  // signed, even

  // Factor L (with constellation scales) and whitened samples z
  localparam int unsigned LW = 24;  // s1.22
  localparam int unsigned LFracW = 22;
  localparam int unsigned ZW = 24;  // s4.19
  localparam int unsigned ZFracW = 19;

  // Inverse factor M = L'^-1 of the unscaled-by-D factor: s8.23
  localparam int unsigned MW = 32;
  localparam int unsigned MFracW = 23;

  // Precoder intermediate B (s1.16) and weights W (s2.15)
  localparam int unsigned PrecodeW = 18;
  localparam int unsigned PrecodeBFracW = 16;
  localparam int unsigned PrecodeWFracW = 15;

  // Path metric, radius and thresholds: u8.16, saturating
  localparam int unsigned MetricW = 24;
  localparam int unsigned MetricFracW = 16;

  // LLR scale as mantissa and exponent: value = mant * 2^(exp - 15)
  localparam int unsigned ScaleMantW = 16;
  localparam int unsigned ScaleExpW = 8;

  // Bus widths
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned RxDataW = StreamLanes * 2 * SampleW;  // 1024
  localparam int unsigned LlrDataW = 256;
  localparam int unsigned LlrPerBeat = LlrDataW / LlrW;  // 32
  localparam int unsigned DlDataW = RxDataW;
  localparam int unsigned RxUserW = 1 + SeqW;  // {seq, start}
  localparam int unsigned AxiDataW = 512;
  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiIdW = 4;

  // CONFIGURATION
  typedef enum logic [0:0] {
    VariantInline    = 1'b0,
    VariantLookaside = 1'b1
  } pra_variant_e;

  typedef struct packed {
    pra_variant_e variant;
    int unsigned max_rx;  // antennas, multiple of stream_lanes / 2
    int unsigned num_engines;
    int unsigned max_layers;
    int unsigned max_k;
    int unsigned bank_depth;
    int unsigned max_segments;
    int unsigned ps_blocks;  // per depth stage
    int unsigned psk_per_ps;
    int unsigned mac_lanes;  // complex MACs in gram and whiten
    int unsigned ctx_slots;
    int unsigned job_queue_depth;
    int unsigned engine_queue_depth;
    int unsigned engine_max_vectors;  // in the depth stages
    int unsigned engine_loop_vectors;  // while a vector of more than four layers is in
    int unsigned stage_contexts;  // vector contexts per depth stage
    int unsigned rob_depth;  // per engine bank
    int unsigned axi_data_width;
    int unsigned axi_addr_width;
    int unsigned axi_id_width;
    int unsigned axi_max_bursts;  // outstanding read bursts
  } pra_cfg_t;

  localparam pra_cfg_t FullCfg = '{
      variant: VariantInline,
      max_rx: 64,
      num_engines: 4,
      max_layers: 8,
      max_k: 64,
      bank_depth: 64,
      max_segments: 16,
      ps_blocks: 8,
      psk_per_ps: 2,
      mac_lanes: 32,
      ctx_slots: 4,
      job_queue_depth: 8,
      engine_queue_depth: 4,
      engine_max_vectors: 11,
      engine_loop_vectors: 7,
      stage_contexts: 4,
      rob_depth: 16,
      axi_data_width: 512,
      axi_addr_width: 64,
      axi_id_width: 4,
      axi_max_bursts: 32
  };

  // Variants of the full build differ in these fields only
  function automatic pra_cfg_t derive_cfg(pra_cfg_t base, pra_variant_e variant,
                                          int unsigned max_rx, int unsigned num_engines);
    pra_cfg_t cfg;
    cfg = base;
    cfg.variant = variant;
    cfg.max_rx = max_rx;
    cfg.num_engines = num_engines;
    return cfg;
  endfunction

  localparam pra_cfg_t ReducedCfg = derive_cfg(FullCfg, VariantInline, 16, 2);

  // Antenna lanes per stream beat and beats per antenna column of a build.
  // A build of fewer antennas than one beat carries uses its low lanes only.
  function automatic int unsigned ant_lanes(pra_cfg_t cfg);
    return (cfg.max_rx < StreamLanes) ? cfg.max_rx : StreamLanes;
  endfunction

  function automatic int unsigned ant_blocks(pra_cfg_t cfg);
    return (cfg.max_rx + StreamLanes - 1) / StreamLanes;
  endfunction

  localparam pra_cfg_t FullLookasideCfg = derive_cfg(FullCfg, VariantLookaside, 64, 4);

  // Full build with one engine, for checks whose run time grows with the
  // engine count (elaboration of the whole top)
  localparam pra_cfg_t OneEngineCfg = derive_cfg(FullCfg, VariantInline, 64, 1);

  // JOBS
  typedef enum logic [1:0] {
    QamQpsk = 2'd0,
    Qam16   = 2'd1,
    Qam64   = 2'd2,
    Qam256  = 2'd3
  } pra_qam_e;

  typedef enum logic [0:0] {
    FillClamped = 1'b0,
    FillWorst   = 1'b1
  } pra_fill_e;

  typedef struct packed {
    logic [SeqW-1:0]          seq;
    logic                     downlink;
    logic [RxW-1:0]           n_rx;
    logic [LayerW-1:0]        n_layers;
    pra_qam_e [MaxLayers-1:0] qam;         // per original layer
    logic [KW-1:0]            k;
    logic [SegW-1:0]          segments;
    logic [AlphaW-1:0]        alpha;
    logic [N0W-1:0]           n0;
    logic [GainW-1:0]         gain;
    logic [ReCntW-1:0]        group_size;
    logic                     mmse;
    pra_fill_e                fill;
  } pra_job_t;

  // Lookaside descriptor as the DMA holds it after the fetch
  typedef struct packed {
    pra_job_t            job;
    logic [AxiAddrW-1:0] h_addr;
    logic [AxiAddrW-1:0] y_addr;
    logic [AxiAddrW-1:0] llr_addr;
    logic [AxiAddrW-1:0] status_addr;
  } pra_desc_t;

  // Job queue as the framer sees it, head at index 0
  typedef struct packed {
    logic [JobQueueDepth-1:0]     valid;
    pra_job_t [JobQueueDepth-1:0] job;
  } pra_jobq_view_t;

  // GROUP PIPELINE PAYLOADS
  typedef struct packed {
    logic signed [SampleW-1:0] im;
    logic signed [SampleW-1:0] re;
  } pra_cplx16_t;

  typedef enum logic [1:0] {
    BeatChannel = 2'd0,
    BeatSample  = 2'd1,
    BeatSymbol  = 2'd2,
    BeatClose   = 2'd3
  } pra_beat_kind_e;

  // One framed beat. A close beat ends every group that reached a consumer:
  // drop set means the group was cut in its channel part, and re_count gives
  // the complete REs received.
  typedef struct packed {
    pra_job_t                      job;
    pra_beat_kind_e                kind;
    logic [LayerIdxW-1:0]          col;
    logic [ReIdxW-1:0]             re;
    logic [AntBlockW-1:0]          block;
    logic                          drop;
    logic [ReCntW-1:0]             re_count;
    pra_cplx16_t [StreamLanes-1:0] data;
  } pra_beat_t;

  typedef struct packed {
    logic signed [GramW-1:0] im;
    logic signed [GramW-1:0] re;
  } pra_cplx_gram_t;

  // H^H H (+ N0 I), upper triangle valid, scaled by 2^exp
  typedef struct packed {
    pra_job_t                                      job;
    logic signed [ExpW-1:0]                        exp;
    pra_cplx_gram_t [MaxLayers-1:0][MaxLayers-1:0] g;    // [row][col]
  } pra_gram_t;

  typedef struct packed {
    logic signed [LW-1:0] im;
    logic signed [LW-1:0] re;
  } pra_cplx_l_t;

  typedef struct packed {
    logic signed [MW-1:0] im;
    logic signed [MW-1:0] re;
  } pra_cplx_m_t;

  typedef struct packed {
    logic signed [PrecodeW-1:0] im;
    logic signed [PrecodeW-1:0] re;
  } pra_cplx_w_t;

  typedef struct packed {
    logic signed [ZW-1:0] im;
    logic signed [ZW-1:0] re;
  } pra_cplx_z_t;

  typedef struct packed {
    logic [ScaleMantW-1:0]       mant;
    logic signed [ScaleExpW-1:0] exp;
  } pra_scale_t;

  // Per-group scalars of a context
  typedef struct packed {
    pra_job_t                            job;
    logic signed [ExpW-1:0]              exp;
    logic                                rank_deficient;
    logic [MaxLayers-1:0][LayerIdxW-1:0] perm;            // depth -> original layer
    logic [MetricW-1:0]                  radius;
    logic [MetricW-1:0]                  seg_step;        // radius / segments
    pra_scale_t                          llr_scale;       // gain / N0
    logic [MaxLayers-1:0][MetricW-1:0]   bias;            // N0 c^2 per depth
  } pra_ctx_grp_t;

  // Factorization result: L by depth (with constellation scales) and M
  typedef struct packed {
    pra_ctx_grp_t                               grp;
    pra_cplx_l_t [MaxLayers-1:0][MaxLayers-1:0] l;    // [depth][depth]
    pra_cplx_m_t [MaxLayers-1:0][MaxLayers-1:0] m;    // [depth][depth]
  } pra_fact_t;

  // Context row as an engine stage or LLR unit reads it
  typedef struct packed {
    logic [SlotW-1:0]     slot;
    logic [LayerIdxW-1:0] depth;
  } pra_ctx_req_t;

  typedef struct packed {
    pra_ctx_grp_t                grp;
    pra_cplx_l_t [MaxLayers-1:0] row;  // l[depth][0..depth]
    pra_qam_e                    qam;  // of this depth
  } pra_ctx_rsp_t;

  // DETECTION PAYLOADS
  // A whitened vector handed to an engine
  typedef struct packed {
    logic [KW-1:0]               k;         // K of the group, for admission
    pra_cplx_z_t [MaxLayers-1:0] z;         // by depth
    logic [LayerW-1:0]           n_layers;
    logic [SlotW-1:0]            slot;
    logic [RobIdxW-1:0]          tag;
    logic [ReIdxW-1:0]           re;
    logic [SeqW-1:0]             seq;
    logic                        last;      // last complete RE of its group
  } pra_vec_t;

  // A stored path: metric and symbol indices by depth
  typedef struct packed {
    logic [MetricW-1:0]             metric;
    logic [MaxLayers-1:0][SymW-1:0] sym;
  } pra_path_t;

  // ENGINE STAGE PAYLOADS
  // A stage holds up to four vectors, told apart by their context (vid).
  // Context c writes output bank c mod 2.
  typedef struct packed {
    logic [StageCtxW-1:0]        vid;
    logic                        root;     // entry stage: deal the rings
    logic                        nearest;  // nearest-point mode
    logic [LayerIdxW-1:0]        depth;
    pra_qam_e                    qam;
    pra_cplx_z_t                 zt;
    pra_cplx_l_t [MaxLayers-1:0] row;      // l[depth][0..depth]
    logic [MetricW-1:0]          radius;   // current radius of the attempt
  } pra_stage_vec_t;

  // Survivor from the fetch to the PC block; last closes the attempt
  typedef struct packed {
    pra_path_t            path;
    logic [StageCtxW-1:0] vid;
    logic                 last;
  } pra_surv_t;

  // Child from a PS block to its sorter; eoa marks the end of an attempt
  // and carries no path.
  typedef struct packed {
    pra_path_t            path;
    logic [StageCtxW-1:0] vid;
    logic                 eoa;
  } pra_child_t;

  // Thresholds of one attempt, given to the sorters before its first child
  // In nearest-point mode radius is the original radius, and the sorter
  // places its one child with radius = child metric + original radius.
  typedef struct packed {
    logic [StageCtxW-1:0] vid;
    logic                 nearest;
    logic [MetricW-1:0]   radius;
    logic [MetricW-1:0]   seg_step;
    logic [SegW-1:0]      segments;
  } pra_sort_cfg_t;

  // One vector's LLRs in original layer and bit order
  typedef struct packed {
    logic signed [MaxBits-1:0][LlrW-1:0] llr;
    logic [BitCntW-1:0]                  n_bits;
    logic [RobIdxW-1:0]                  tag;
    logic [SeqW-1:0]                     seq;
    logic [ReIdxW-1:0]                   re;
    logic                                last;
  } pra_llr_rec_t;

  // Events counted by the CSR, one cycle each
  typedef struct packed {
    logic            vector_done;
    logic [5:0]      paths_dropped;   // this cycle, summed over 32 sorters
    logic            retry;
    logic            fallback;
    logic            rank_deficient;
    logic            framing_error;
    logic [SeqW-1:0] framing_seq;
    logic            bus_error;
    logic            re_precoded;     // last beat of a precoded RE taken
    logic            desc_done;       // descriptor status written
    logic            desc_error;      // descriptor refused or aborted
  } pra_event_t;

  // BUS TYPES
  typedef struct packed {
    logic [ApbAddrW-1:0]   paddr;
    logic [2:0]            pprot;
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [ApbDataW-1:0]   pwdata;
    logic [ApbDataW/8-1:0] pstrb;
  } pra_apb_req_t;

  typedef struct packed {
    logic                pready;
    logic [ApbDataW-1:0] prdata;
    logic                pslverr;
  } pra_apb_rsp_t;

  typedef struct packed {
    logic               tvalid;
    logic [RxDataW-1:0] tdata;
    logic [RxUserW-1:0] tuser;
    logic               tlast;
  } pra_axis_rx_req_t;

  typedef struct packed {
    logic                  tvalid;
    logic [LlrDataW-1:0]   tdata;
    logic [LlrDataW/8-1:0] tkeep;
    logic                  tlast;
  } pra_axis_llr_req_t;

  typedef struct packed {
    logic               tvalid;
    logic [DlDataW-1:0] tdata;
    logic               tlast;
  } pra_axis_dl_req_t;

  typedef struct packed {logic tready;} pra_axis_rsp_t;

  typedef struct packed {
    logic [AxiIdW-1:0]     awid;
    logic [AxiAddrW-1:0]   awaddr;
    logic [7:0]            awlen;
    logic [2:0]            awsize;
    logic [1:0]            awburst;
    logic                  awvalid;
    logic [AxiDataW-1:0]   wdata;
    logic [AxiDataW/8-1:0] wstrb;
    logic                  wlast;
    logic                  wvalid;
    logic                  bready;
    logic [AxiIdW-1:0]     arid;
    logic [AxiAddrW-1:0]   araddr;
    logic [7:0]            arlen;
    logic [2:0]            arsize;
    logic [1:0]            arburst;
    logic                  arvalid;
    logic                  rready;
  } pra_axi_req_t;

  typedef struct packed {
    logic                awready;
    logic                wready;
    logic [AxiIdW-1:0]   bid;
    logic [1:0]          bresp;
    logic                bvalid;
    logic                arready;
    logic [AxiIdW-1:0]   rid;
    logic [AxiDataW-1:0] rdata;
    logic [1:0]          rresp;
    logic                rlast;
    logic                rvalid;
  } pra_axi_rsp_t;

  // CONSTELLATIONS
  function automatic int unsigned qam_bits(pra_qam_e qam);
    return 2 * (int'(qam) + 1);
  endfunction

  // Points per axis minus one, so the largest odd coordinate
  function automatic int unsigned qam_max_coord(pra_qam_e qam);
    return (1 << (int'(qam) + 1)) - 1;
  endfunction

  // Reciprocal of the segment count, round(2^16 / l) for l = 1..16
  localparam int unsigned RecipW = 17;
  localparam int unsigned RecipFracW = 16;

  function automatic logic [RecipW-1:0] seg_recip(logic [SegW-1:0] segments);
    logic [RecipW-1:0] recip;
    unique case (segments)
      5'd1: recip = 17'd65536;
      5'd2: recip = 17'd32768;
      5'd3: recip = 17'd21845;
      5'd4: recip = 17'd16384;
      5'd5: recip = 17'd13107;
      5'd6: recip = 17'd10923;
      5'd7: recip = 17'd9362;
      5'd8: recip = 17'd8192;
      5'd9: recip = 17'd7282;
      5'd10: recip = 17'd6554;
      5'd11: recip = 17'd5958;
      5'd12: recip = 17'd5461;
      5'd13: recip = 17'd5041;
      5'd14: recip = 17'd4681;
      5'd15: recip = 17'd4369;
      5'd16: recip = 17'd4096;
      default: recip = '0;
    endcase
    return recip;
  endfunction

  // Odd-integer coordinate of a 4-bit symbol index: 2 * index - 15
  function automatic logic signed [4:0] sym_coord(logic [3:0] index);
    return 5'($signed({1'b0, index, 1'b0}) - 6'sd15);
  endfunction

endpackage
