// Test plan cover points of the inline build, seen at its ports only.
module pra_cover_inline
  import pra_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input pra_apb_req_t      apb_req_i,
    input pra_apb_rsp_t      apb_rsp_o,
    input pra_axis_rx_req_t  rx_req_i,
    input pra_axis_rsp_t     rx_rsp_o,
    input pra_axis_llr_req_t llr_req_o,
    input pra_axis_rsp_t     llr_rsp_i,
    input pra_axis_dl_req_t  dl_req_o,
    input pra_axis_rsp_t     dl_rsp_i,
    input logic              irq_o
);

  // REGISTER ADDRESSES
  localparam logic [ApbAddrW-1:0] AddrJobDim = 'h010;
  localparam logic [ApbAddrW-1:0] AddrJobSearch = 'h014;
  localparam logic [ApbAddrW-1:0] AddrJobQam = 'h018;
  localparam logic [ApbAddrW-1:0] AddrJobPush = 'h028;
  localparam logic [ApbAddrW-1:0] AddrRobHwm = 'h04C;
  localparam logic [ApbAddrW-1:0] AddrCntDropped = 'h084;
  localparam logic [ApbAddrW-1:0] AddrCntRetry = 'h088;
  localparam logic [ApbAddrW-1:0] AddrCntFallback = 'h08C;
  localparam logic [ApbAddrW-1:0] AddrCntRankDef = 'h090;
  localparam logic [ApbAddrW-1:0] AddrCntFraming = 'h094;

  localparam int unsigned RobSlots = 64;  // 4 engines of 16 records

  // APB TRANSFERS
  logic apb_done;
  logic apb_write;
  logic apb_read;
  logic push_accepted;

  assign apb_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready;
  assign apb_write = apb_done && apb_req_i.pwrite;
  assign apb_read = apb_done && !apb_req_i.pwrite && !apb_rsp_o.pslverr;
  assign push_accepted = apb_read && apb_req_i.paddr == AddrJobPush && apb_rsp_o.prdata[4];

  function automatic logic read_nonzero(logic [ApbAddrW-1:0] address);
    return apb_read && apb_req_i.paddr == address && apb_rsp_o.prdata != '0;
  endfunction

  // STAGING SHADOW
  logic [31:0] job_dim_q;
  logic [31:0] job_search_q;
  logic [31:0] job_qam_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_dim_q <= '0;
      job_search_q <= '0;
      job_qam_q <= '0;
    end else if (apb_write) begin
      if (apb_req_i.paddr == AddrJobDim) job_dim_q <= apb_req_i.pwdata;
      if (apb_req_i.paddr == AddrJobSearch) job_search_q <= apb_req_i.pwdata;
      if (apb_req_i.paddr == AddrJobQam) job_qam_q <= apb_req_i.pwdata;
    end
  end

  logic [6:0] push_rx;
  logic [3:0] push_layers;
  logic [4:0] push_group;
  logic       push_downlink;
  logic [6:0] push_k;
  logic [4:0] push_segments;
  logic [3:0] push_orders;  // one bit per QAM code used by a layer

  assign push_rx = job_dim_q[6:0];
  assign push_layers = job_dim_q[11:8];
  assign push_group = job_dim_q[20:16];
  assign push_downlink = job_dim_q[24];
  assign push_k = job_search_q[6:0];
  assign push_segments = job_search_q[12:8];

  always_comb begin
    push_orders = '0;
    for (int layer = 0; layer < 8; layer++) begin
      if (layer < int'(push_layers) && !job_qam_q[3*layer+2]) push_orders[job_qam_q[3*layer+:2]] = 1'b1;
    end
  end

  // JOBS BY SEQUENCE NUMBER
  logic [15:0][6:0] seq_rx;
  logic [15:0][3:0] seq_layers;
  logic [15:0][4:0] seq_group;
  logic [15:0]      seq_downlink;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_rx <= '0;
      seq_layers <= '0;
      seq_group <= '0;
      seq_downlink <= '0;
    end else if (push_accepted) begin
      seq_rx[apb_rsp_o.prdata[3:0]] <= push_rx;
      seq_layers[apb_rsp_o.prdata[3:0]] <= push_layers;
      seq_group[apb_rsp_o.prdata[3:0]] <= push_group;
      seq_downlink[apb_rsp_o.prdata[3:0]] <= push_downlink;
    end
  end

  // RECEIVE STREAM FRAMES
  logic        rx_beat;
  logic        rx_start;
  logic [3:0]  rx_seq;
  logic        in_group_q;
  logic        seen_group_q;
  logic [3:0]  last_seq_q;
  logic        group_downlink_q;
  logic [10:0] beat_count_q;
  logic [10:0] channel_beats_q;
  logic [10:0] total_beats_q;
  logic [10:0] start_channel_beats;
  logic [10:0] start_total_beats;
  logic [10:0] beat_index;
  logic        group_complete;  // channel part of the open group arrived
  logic        missing_tlast;
  logic        seq_mismatch;
  logic        tlast_channel;
  logic        tlast_sample;
  logic [7:0]  ul_pending_q;  // uplink groups whose last LLR record is due
  logic [7:0]  dl_pending_q;

  assign rx_beat = rx_req_i.tvalid && rx_rsp_o.tready;
  assign rx_start = rx_beat && rx_req_i.tuser[0];
  assign rx_seq = rx_req_i.tuser[4:1];

  always_comb begin
    logic [10:0] column_beats;
    column_beats = seq_rx[rx_seq] > 7'd32 ? 11'd2 : 11'd1;
    start_channel_beats = 11'(seq_layers[rx_seq]) * column_beats;
    start_total_beats = start_channel_beats +
        (seq_downlink[rx_seq] ? 11'(seq_group[rx_seq]) : 11'(seq_group[rx_seq]) * column_beats);
  end

  assign beat_index = rx_start ? '0 : beat_count_q;
  assign group_complete = in_group_q && beat_count_q >= channel_beats_q;
  assign missing_tlast = rx_start && in_group_q;
  assign seq_mismatch = rx_start && seen_group_q && rx_seq != last_seq_q + 4'd1;
  assign tlast_channel = rx_beat && rx_req_i.tlast && !rx_start && in_group_q &&
      beat_index + 11'd1 < channel_beats_q;
  assign tlast_sample = rx_beat && rx_req_i.tlast && !rx_start && in_group_q &&
      beat_index + 11'd1 >= channel_beats_q && beat_index + 11'd1 < total_beats_q;

  logic ul_closed;
  logic dl_closed;
  logic ul_done;
  logic dl_done;

  // A group counts as pending once its channel part is in and its input ends
  assign ul_closed = in_group_q && !group_downlink_q &&
      ((rx_beat && rx_req_i.tlast && !rx_start && beat_index + 11'd1 > channel_beats_q) ||
       (rx_start && group_complete));
  assign dl_closed = in_group_q && group_downlink_q &&
      ((rx_beat && rx_req_i.tlast && !rx_start && beat_index + 11'd1 > channel_beats_q) ||
       (rx_start && group_complete));
  assign ul_done = llr_req_o.tvalid && llr_rsp_i.tready && llr_req_o.tlast;
  assign dl_done = dl_req_o.tvalid && dl_rsp_i.tready && dl_req_o.tlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_group_q <= 1'b0;
      seen_group_q <= 1'b0;
      last_seq_q <= '0;
      group_downlink_q <= 1'b0;
      beat_count_q <= '0;
      channel_beats_q <= '0;
      total_beats_q <= '0;
      ul_pending_q <= '0;
      dl_pending_q <= '0;
    end else begin
      if (rx_start) begin
        seen_group_q <= 1'b1;
        last_seq_q <= rx_seq;
        group_downlink_q <= seq_downlink[rx_seq];
        channel_beats_q <= start_channel_beats;
        total_beats_q <= start_total_beats;
      end
      if (rx_beat) begin
        beat_count_q <= beat_index + 11'd1;
        in_group_q <= !rx_req_i.tlast && (rx_start || in_group_q);
      end
      ul_pending_q <= ul_pending_q + 8'(ul_closed) - 8'(ul_done && ul_pending_q != 0);
      dl_pending_q <= dl_pending_q + 8'(dl_closed) - 8'(dl_done && dl_pending_q != 0);
    end
  end

  // RESET OBSERVATION
  // These flops have no reset, because they must still hold the traffic
  // state of the cycle before a reset while the reset is asserted.
  logic rst_q;
  logic ul_busy_hold;
  logic dl_busy_hold;
  logic rx_busy_hold;

  initial begin
    rst_q = 1'b0;
    ul_busy_hold = 1'b0;
    dl_busy_hold = 1'b0;
    rx_busy_hold = 1'b0;
  end

  always @(posedge clk_i) begin
    rst_q <= rst_ni;
    if (rst_ni) begin
      ul_busy_hold <= ul_pending_q != 0;
      dl_busy_hold <= dl_pending_q != 0;
      rx_busy_hold <= in_group_q;
    end
  end

  // COVER POINTS
  reset_mid_uplink: cover property (@(posedge clk_i) !rst_ni && rst_q && ul_busy_hold);
  reset_mid_downlink: cover property (@(posedge clk_i) !rst_ni && rst_q && dl_busy_hold);
  reset_mid_input_group: cover property (@(posedge clk_i) !rst_ni && rst_q && rx_busy_hold);
  apb_first_cycle_after_reset: cover property (@(posedge clk_i) rst_ni && !rst_q && apb_req_i.psel);

  new_group_in_flight: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_start && !seq_downlink[rx_seq] && ul_pending_q != 0);
  framing_missing_tlast: cover property (@(posedge clk_i) disable iff (!rst_ni) missing_tlast);
  framing_tlast_channel: cover property (@(posedge clk_i) disable iff (!rst_ni) tlast_channel);
  framing_tlast_sample: cover property (@(posedge clk_i) disable iff (!rst_ni) tlast_sample);
  framing_seq_mismatch: cover property (@(posedge clk_i) disable iff (!rst_ni) seq_mismatch);

  rx_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      rx_req_i.tvalid && !rx_rsp_o.tready);
  llr_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      llr_req_o.tvalid && !llr_rsp_i.tready);
  dl_backpressure: cover property (@(posedge clk_i) disable iff (!rst_ni)
      dl_req_o.tvalid && !dl_rsp_i.tready);

  all_children_fail: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntRetry));
  fallback: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntFallback));
  paths_dropped: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntDropped));
  rank_deficient: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntRankDef));
  framing_counted: cover property (@(posedge clk_i) disable iff (!rst_ni) read_nonzero(AddrCntFraming));
  rob_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_req_i.paddr == AddrRobHwm && apb_rsp_o.prdata[7:0] >= 8'(RobSlots));
  irq_raised: cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o);

  // Every bit of a K = 1 record comes from the one survivor, so all survivors agree
  survivors_agree_k1: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_k == 7'd1);
  k_64: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_k == 7'd64);
  segments_1: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_segments == 5'd1);
  segments_16: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_segments == 5'd16);
  group_size_1: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_group == 5'd1);
  group_size_16: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_group == 5'd16);
  qpsk_256_mixed: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_orders[0] && push_orders[3]);
  fill_worst: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && job_search_q[16]);
  mmse_uplink: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && job_search_q[17]);

  // Written out one by one, because the points of a generate loop are merged
  uplink_qpsk: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_orders[0]);
  uplink_qam16: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_orders[1]);
  uplink_qam64: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_orders[2]);
  uplink_qam256: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_orders[3]);

  uplink_layers_1: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd1);
  uplink_layers_2: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd2);
  uplink_layers_3: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd3);
  uplink_layers_4: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd4);
  uplink_layers_5: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd5);
  uplink_layers_6: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd6);
  uplink_layers_7: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd7);
  uplink_layers_8: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && !push_downlink && push_layers == 4'd8);

  downlink_rank_1: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd1);
  downlink_rank_2: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd2);
  downlink_rank_3: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd3);
  downlink_rank_4: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd4);
  downlink_rank_5: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd5);
  downlink_rank_6: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd6);
  downlink_rank_7: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd7);
  downlink_rank_8: cover property (@(posedge clk_i) disable iff (!rst_ni)
      push_accepted && push_downlink && push_layers == 4'd8);

endmodule

bind pra_inline pra_cover_inline u_pra_cover_inline (.*);
