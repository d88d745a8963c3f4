// Internal formats and payloads of the path extension unit.
package pra_extend_pkg;

  import pra_pkg::*;

  // NAMED WIDTHS
  localparam int unsigned CountW = 16;  // report counts
  localparam int unsigned MaxRings = 32;  // 256-QAM
  localparam int unsigned RingW = $clog2(MaxRings);
  localparam int unsigned RingCntW = $clog2(MaxRings + 1);
  localparam int unsigned PointW = 4;  // index of a point in its quadrant or side
  localparam int unsigned IndexW = 9;  // points of one survivor in one unit
  localparam int unsigned SurvSlots = 3;  // survivor slots of a PS block
  localparam int unsigned SurvSlotW = $clog2(SurvSlots);
  localparam int unsigned PcStages = 19;  // S0 to S18 of the PC block
  localparam int unsigned LttW = 23;  // l_tt, u1.22
  localparam int unsigned L2W = 23;  // l_tt^2, u2.20
  localparam int unsigned PcW = 24;  // s5.18
  localparam int unsigned PcWideW = 34;  // Pc before rounding, 22 fraction bits
  localparam int unsigned QW = 25;  // l_tt * Pc, 18 fraction bits
  localparam int unsigned Pc2W = 28;  // u12.16
  localparam int unsigned EnergyW = 28;  // pc2 + ring energy
  localparam int unsigned DW = 25;  // r - Gamma, s8.16
  localparam int unsigned MagW = 19;  // u7.12
  localparam int unsigned RootW = 17;  // floor(sqrt(D * 2^8))
  localparam int unsigned SqrtTabW = 21;  // sqrt(rho2), u5.16
  localparam int unsigned AngleW = 16;  // 2^16 units per turn
  localparam int unsigned QuarterAngleW = AngleW - 2;
  localparam int unsigned MultW = 29;  // odd multiples of q
  localparam int unsigned SumW = 32;  // q.re x.re + q.im x.im + bias
  localparam int unsigned ThrW = 31;  // loop bias
  localparam int unsigned CordicIter = 12;
  localparam int unsigned CordicW = 30;  // x and y, 20 fraction bits
  localparam int unsigned CordicAngleW = 22;  // 2^20 units per turn, signed
  localparam int unsigned CordicGain = 39797;  // 2^16 / prod sqrt(1 + 2^-2i)
  localparam int unsigned NearCount = 7;  // l_tt times 2, 4, ..., 14
  localparam int unsigned NearW = 27;  // l_tt * 14 at 22 fraction bits

  function automatic logic [RingCntW-1:0] ring_count(pra_qam_e qam);
    logic [RingCntW-1:0] count;
    unique case (qam)
      QamQpsk: count = 6'd1;
      Qam16:   count = 6'd3;
      Qam64:   count = 6'd9;
      default: count = 6'd32;
    endcase
    return count;
  endfunction

  function automatic logic [SurvSlotW-1:0] next_slot(logic [SurvSlotW-1:0] slot);
    return slot == SurvSlotW'(SurvSlots - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [8:0] qam_size(pra_qam_e qam);
    return 9'(1 << qam_bits(qam));
  endfunction

  // PAYLOADS
  // Values of a stage vector that the PS blocks read by vid
  typedef struct packed {
    logic                 root;
    logic                 nearest;
    logic                 force_pass;  // radius saturated
    logic [LayerIdxW-1:0] depth;
    pra_qam_e             qam;
    logic [L2W-1:0]       l2;
  } pra_ext_ctx_t;

  // Survivor as the PC block hands it to a PS block
  typedef struct packed {
    logic [StageCtxW-1:0] vid;
    logic                 eoa;          // end of attempt, no survivor
    pra_path_t            path;
    logic signed [QW-1:0] q_re;
    logic signed [QW-1:0] q_im;
    logic [Pc2W-1:0]      pc2;
    logic [AngleW-1:0]    theta;        // nearest symbol in the top byte in nearest mode
    logic signed [DW-1:0] margin;       // r - Gamma
    logic [RingCntW-1:0]  reach_first;  // first reached ring
    logic [RingCntW-1:0]  reach_end;    // one past the last reached ring
    logic [RingCntW-1:0]  k0;
  } pra_ext_token_t;

  // Ring setup data a PSK unit reads from its survivor slot
  typedef struct packed {
    logic [StageCtxW-1:0] vid;
    logic                 eoa;
    logic [Pc2W-1:0]      pc2;
    logic [AngleW-1:0]    theta;        // nearest symbol in the top byte in nearest mode
    logic signed [DW-1:0] margin;
    logic [RingCntW-1:0]  reach_first;  // first reached ring
    logic [RingCntW-1:0]  reach_end;    // one past the last reached ring
    logic [RingCntW-1:0]  k0;
  } pra_ext_setup_t;

  // q of a survivor slot
  typedef struct packed {
    logic signed [QW-1:0] re;
    logic signed [QW-1:0] im;
  } pra_ext_q_t;

  function automatic logic signed [MultW-1:0] times(logic signed [QW-1:0] value,
                                                    logic [3:0] magnitude);
    return MultW'(value) * $signed({1'b0, magnitude});
  endfunction

  // One ring, or the end of a survivor, for the walk
  typedef struct packed {
    logic                 done;        // end marker of the survivor
    logic                 eoa;
    logic [SurvSlotW-1:0] slot;
    logic                 force_pass;
    logic                 dist_ok;     // r >= Gamma
    logic [2:0]           quarter;     // points per quadrant
    logic                 point;       // nearest point, not a ring
    logic [7:0]           key;         // ring, or the point's two coordinates
    logic [1:0]           quad0;
    logic [1:0]           index0;
    logic [EnergyW-1:0]   energy;      // pc2 + ring energy
  } pra_ext_ring_t;

  // One examined point, or the end of a survivor, for the merger
  typedef struct packed {
    logic               done;
    logic               eoa;
    logic [IndexW-1:0]  index;  // point number of a child, or points of the survivor
    logic [SymW-1:0]    sym;
    logic [MetricW-1:0] delta;  // metric increment, clamped at 2^24 - 1
  } pra_ext_result_t;

endpackage
