// Block-scaled Gram matrix of a group's channel columns.
module pra_gram #(
    parameter pra_pkg::pra_cfg_t Cfg = pra_pkg::FullCfg,
    parameter type beat_t = pra_pkg::pra_beat_t,
    parameter type gram_t = pra_pkg::pra_gram_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  beat_valid_i,
    output logic  beat_ready_o,
    input  beat_t beat_i,
    output logic  gram_valid_o,
    input  logic  gram_ready_i,
    output gram_t gram_o
);

  import pra_pkg::*;

  localparam int unsigned Lanes = StreamLanes;
  localparam int unsigned Layers = Cfg.max_layers;
  localparam int unsigned Blocks = (Cfg.max_rx + Lanes - 1) / Lanes;
  localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1;
  localparam int unsigned ColW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned Depth = 2 * Layers * Blocks;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned ProdW = 2 * SampleW;
  localparam int unsigned Tree1W = ProdW + 2;  // four products
  localparam int unsigned Tree2W = Tree1W + 2;
  localparam int unsigned SumW = Tree2W + 2;
  localparam int unsigned AccW = 40;  // 30 fraction bits
  localparam int unsigned LoadW = AccW + 2;  // 32 fraction bits
  localparam int unsigned LeadW = $clog2(LoadW);
  localparam int unsigned WideW = LoadW + 28;

  typedef pra_cplx16_t [Lanes-1:0] word_t;

  typedef struct packed {
    logic            last;
    logic            first;  // first block of the pair
    logic [ColW-1:0] row;
    logic [ColW-1:0] col;
  } tag_t;

  typedef struct packed {
    logic signed [AccW-1:0] im;
    logic signed [AccW-1:0] re;
  } acc_t;

  typedef struct packed {
    logic signed [LoadW-1:0] im;
    logic signed [LoadW-1:0] re;
  } load_t;

  // INPUT BUFFERS
  logic ready_q;  // low in reset and in the first cycle after it
  logic [1:0] full_q;
  logic [1:0] full_d;
  pra_job_t job_q[2];
  logic fill_q;
  logic fill_d;
  logic read_q;
  logic read_d;
  logic beat_fire;
  logic channel_fire;
  logic close_fire;
  logic release_buffer;

  assign beat_ready_o = ready_q;
  assign beat_fire = beat_valid_i && beat_ready_o;
  assign channel_fire = beat_fire && (beat_i.kind == BeatChannel);
  assign close_fire = beat_fire && (beat_i.kind == BeatClose) && !beat_i.drop;

  logic unused_beat;
  assign unused_beat = ^{beat_i.re, beat_i.re_count};

  always_comb begin
    full_d = full_q;
    fill_d = fill_q;
    read_d = read_q;
    if (close_fire) begin
      full_d[fill_q] = 1'b1;
      fill_d = !fill_q;
    end
    if (release_buffer) begin
      full_d[read_q] = 1'b0;
      read_d = !read_q;
    end
  end

  // The ready is registered from the next buffer state, because in the
  // ingress it enables every flop of a routed beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      full_q  <= '0;
      fill_q  <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      ready_q <= !full_d[fill_d];
      full_q  <= full_d;
      fill_q  <= fill_d;
      read_q  <= read_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_fire) begin
      job_q[fill_q] <= beat_i.job;
    end
  end

  // Lanes above n_rx are written as zero so that the MAC needs no mask.
  word_t write_word;
  logic [AddrW-1:0] write_addr;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if ((int'(beat_i.block) * Lanes + lane) < int'(beat_i.job.n_rx)) begin
        write_word[lane] = beat_i.data[lane];
      end else begin
        write_word[lane] = '0;
      end
    end
    write_addr = AddrW'((int'(fill_q) * Layers + int'(beat_i.col)) * Blocks + int'(beat_i.block));
  end

  // MAC SEQUENCER
  typedef enum logic [1:0] {
    MacIdle,
    MacIssue,
    MacDrain
  } mac_state_e;

  mac_state_e mac_state_q;
  mac_state_e mac_state_d;
  logic [ColW-1:0] row_q;
  logic [ColW-1:0] row_d;
  logic [ColW-1:0] col_q;
  logic [ColW-1:0] col_d;
  logic [BlockW-1:0] block_q;
  logic [BlockW-1:0] block_d;
  logic [LayerW-1:0] layers_q;
  logic [BlockW-1:0] last_block_q;
  pra_job_t mac_job_q;
  logic issue;
  logic issue_last;
  logic pair_last;
  logic out_load;

  assign issue = (mac_state_q == MacIssue);
  assign pair_last = (block_q == last_block_q);
  assign issue_last = issue && pair_last && (LayerW'(row_q) == layers_q - 1)
      && (LayerW'(col_q) == layers_q - 1);
  assign release_buffer = issue_last;

  always_comb begin
    mac_state_d = mac_state_q;
    row_d = row_q;
    col_d = col_q;
    block_d = block_q;
    unique case (mac_state_q)
      MacIdle: begin
        row_d   = '0;
        col_d   = '0;
        block_d = '0;
        if (full_q[read_q]) begin
          mac_state_d = MacIssue;
        end
      end
      MacIssue: begin
        if (!pair_last) begin
          block_d = block_q + 1'b1;
        end else begin
          block_d = '0;
          if (LayerW'(col_q) == layers_q - 1) begin
            row_d = row_q + 1'b1;
            col_d = row_q + 1'b1;
          end else begin
            col_d = col_q + 1'b1;
          end
        end
        if (issue_last) begin
          mac_state_d = MacDrain;
        end
      end
      MacDrain: begin
        if (out_load) begin
          mac_state_d = MacIdle;
        end
      end
      default: mac_state_d = MacIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_state_q <= MacIdle;
    end else begin
      mac_state_q <= mac_state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    row_q   <= row_d;
    col_q   <= col_d;
    block_q <= block_d;
    if (mac_state_q == MacIdle) begin
      mac_job_q <= job_q[read_q];
      layers_q <= job_q[read_q].n_layers;
      last_block_q <= (int'(job_q[read_q].n_rx) > Lanes) ? BlockW'(Blocks - 1) : '0;
    end
  end

  // CHANNEL RAMS
  // Both RAMs are cut into slices of 12 macros, and every slice takes its
  // enables and addresses from its own register copies, because one cell
  // would otherwise drive the pins of all 46 macros. A channel write reaches
  // the RAMs one cycle after its beat, before the close beat can start the
  // MAC. The copies are unpacked and carry keep, so that Yosys does not merge
  // them.
  localparam int unsigned Slices = 2;
  localparam int unsigned Copies = 2 * Slices;  // row RAM slices, then column
  localparam int unsigned SliceLanes = Lanes / Slices;

  typedef pra_cplx16_t [SliceLanes-1:0] slice_t;

  word_t row_word;
  word_t col_word;
  word_t write_word_q;
  logic [AddrW-1:0] row_addr_d;
  logic [AddrW-1:0] col_addr_d;
  logic write_valid_q[Copies];
  logic [AddrW-1:0] write_addr_q[Copies];
  logic read_valid_q[Copies];
  logic [AddrW-1:0] read_addr_q[Copies];

  assign row_addr_d = AddrW'((int'(read_d) * Layers + int'(row_d)) * Blocks + int'(block_d));
  assign col_addr_d = AddrW'((int'(read_d) * Layers + int'(col_d)) * Blocks + int'(block_d));

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int copy = 0; copy < Copies; copy++) begin
        write_valid_q[copy] <= 1'b0;
        read_valid_q[copy]  <= 1'b0;
      end
    end else begin
      for (int copy = 0; copy < Copies; copy++) begin
        write_valid_q[copy] <= channel_fire;
        read_valid_q[copy]  <= (mac_state_d == MacIssue);
      end
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    write_word_q <= write_word;
    for (int copy = 0; copy < Copies; copy++) begin
      write_addr_q[copy] <= write_addr;
      read_addr_q[copy]  <= (copy < Slices) ? row_addr_d : col_addr_d;
    end
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
    pra_ram_1r1w #(
        .Depth (Depth),
        .data_t(slice_t)
    ) u_row_ram (
        .clk_i  (clk_i),
        .we_i   (write_valid_q[slice]),
        .waddr_i(write_addr_q[slice]),
        .wdata_i(write_word_q[slice*SliceLanes+:SliceLanes]),
        .re_i   (read_valid_q[slice]),
        .raddr_i(read_addr_q[slice]),
        .rdata_o(row_word[slice*SliceLanes+:SliceLanes])
    );

    pra_ram_1r1w #(
        .Depth (Depth),
        .data_t(slice_t)
    ) u_col_ram (
        .clk_i  (clk_i),
        .we_i   (write_valid_q[Slices+slice]),
        .waddr_i(write_addr_q[Slices+slice]),
        .wdata_i(write_word_q[slice*SliceLanes+:SliceLanes]),
        .re_i   (read_valid_q[Slices+slice]),
        .raddr_i(read_addr_q[Slices+slice]),
        .rdata_o(col_word[slice*SliceLanes+:SliceLanes])
    );
  end

  // PIPELINE TAGS
  localparam int unsigned MacStages = 5;  // read, product, three tree levels
  logic [MacStages-1:0] mac_valid_q;
  tag_t mac_tag_q[MacStages];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mac_valid_q <= '0;
    end else begin
      mac_valid_q <= {mac_valid_q[MacStages-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    mac_tag_q[0] <= '{last: issue_last, first: (block_q == '0), row: row_q, col: col_q};
    for (int unsigned stage = 1; stage < MacStages; stage++) begin
      mac_tag_q[stage] <= mac_tag_q[stage-1];
    end
  end

  // PRODUCT LANES
  // conj(h_row) h_col per lane: re = rr + ii, im = ri - ir
  logic signed [ProdW-1:0] prod_rr_q[Lanes];
  logic signed [ProdW-1:0] prod_ii_q[Lanes];
  logic signed [ProdW-1:0] prod_ri_q[Lanes];
  logic signed [ProdW-1:0] prod_ir_q[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    pra_gram_lane u_lane (
        .clk_i(clk_i),
        .row_i(row_word[lane]),
        .col_i(col_word[lane]),
        .rr_o (prod_rr_q[lane]),
        .ii_o (prod_ii_q[lane]),
        .ri_o (prod_ri_q[lane]),
        .ir_o (prod_ir_q[lane])
    );
  end

  // ADDER TREE
  logic signed [Tree1W-1:0] tree1_re_q[Lanes/2];
  logic signed [Tree1W-1:0] tree1_im_q[Lanes/2];
  logic signed [Tree2W-1:0] tree2_re_q[Lanes/8];
  logic signed [Tree2W-1:0] tree2_im_q[Lanes/8];
  logic signed [  SumW-1:0] sum_re_q;
  logic signed [  SumW-1:0] sum_im_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned pair = 0; pair < Lanes / 2; pair++) begin
      tree1_re_q[pair] <= Tree1W'(prod_rr_q[2*pair]) + Tree1W'(prod_ii_q[2*pair])
          + Tree1W'(prod_rr_q[2*pair+1]) + Tree1W'(prod_ii_q[2*pair+1]);
      tree1_im_q[pair] <= Tree1W'(prod_ri_q[2*pair]) - Tree1W'(prod_ir_q[2*pair])
          + Tree1W'(prod_ri_q[2*pair+1]) - Tree1W'(prod_ir_q[2*pair+1]);
    end
    for (int unsigned quad = 0; quad < Lanes / 8; quad++) begin
      tree2_re_q[quad] <= Tree2W'(tree1_re_q[4*quad]) + Tree2W'(tree1_re_q[4*quad+1])
          + Tree2W'(tree1_re_q[4*quad+2]) + Tree2W'(tree1_re_q[4*quad+3]);
      tree2_im_q[quad] <= Tree2W'(tree1_im_q[4*quad]) + Tree2W'(tree1_im_q[4*quad+1])
          + Tree2W'(tree1_im_q[4*quad+2]) + Tree2W'(tree1_im_q[4*quad+3]);
    end
    sum_re_q <= SumW'(tree2_re_q[0]) + SumW'(tree2_re_q[1]) + SumW'(tree2_re_q[2])
        + SumW'(tree2_re_q[3]);
    sum_im_q <= SumW'(tree2_im_q[0]) + SumW'(tree2_im_q[1]) + SumW'(tree2_im_q[2])
        + SumW'(tree2_im_q[3]);
  end

  // ACCUMULATORS
  acc_t acc_q[Layers][Layers];
  tag_t sum_tag;
  logic acc_done_q;

  assign sum_tag = mac_tag_q[MacStages-1];

  always_ff @(posedge clk_i) begin
    if (mac_valid_q[MacStages-1]) begin
      if (sum_tag.first) begin
        acc_q[sum_tag.row][sum_tag.col].re <= AccW'(sum_re_q);
        acc_q[sum_tag.row][sum_tag.col].im <= AccW'(sum_im_q);
      end else begin
        acc_q[sum_tag.row][sum_tag.col].re <= acc_q[sum_tag.row][sum_tag.col].re + AccW'(sum_re_q);
        acc_q[sum_tag.row][sum_tag.col].im <= acc_q[sum_tag.row][sum_tag.col].im + AccW'(sum_im_q);
      end
    end
  end


  // LOADING
  load_t load_q[Layers][Layers];
  logic load_done_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < Layers; row++) begin
      for (int unsigned col = 0; col < Layers; col++) begin
        if ((row <= col) && (col < int'(mac_job_q.n_layers))) begin
          load_q[row][col].re <= {acc_q[row][col].re, 2'b00};
          load_q[row][col].im <= {acc_q[row][col].im, 2'b00};
          if ((row == col) && (mac_job_q.mmse || mac_job_q.downlink)) begin
            load_q[row][col].re <= {acc_q[row][col].re, 2'b00} + LoadW'(mac_job_q.n0);
          end
        end else begin
          load_q[row][col] <= '0;
        end
      end
    end
  end

  // EXPONENT
  // The leading one is taken from the OR of the positive diagonal entries
  // rather than from their maximum. It is the same bit, and the OR needs no
  // chain of eight 42-bit comparisons.
  logic [LoadW-1:0] diag_or;
  logic [LoadW-1:0] diag_or_q;
  logic [LeadW-2:0] lead_pair;  // leading one index / 2
  logic signed [ExpW-1:0] exp_q;
  logic max_done_q;
  logic exp_done_q;

  always_comb begin
    diag_or = '0;
    for (int unsigned row = 0; row < Layers; row++) begin
      if (!load_q[row][row].re[LoadW-1]) begin
        diag_or = diag_or | load_q[row][row].re;
      end
    end
    lead_pair = '0;
    for (int unsigned bit_index = 0; bit_index < LoadW; bit_index++) begin
      if (diag_or_q[bit_index]) begin
        lead_pair = (LeadW - 1)'(bit_index >> 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    diag_or_q <= diag_or;
    exp_q <= ExpW'(30 - 2 * int'(lead_pair));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_done_q  <= 1'b0;
      load_done_q <= 1'b0;
      max_done_q  <= 1'b0;
      exp_done_q  <= 1'b0;
    end else begin
      acc_done_q  <= mac_valid_q[MacStages-1] && sum_tag.last;
      load_done_q <= acc_done_q;
      max_done_q  <= load_done_q;
      // The result waits here while the output register is full. The MAC
      // holds in its drain state until then, so the accumulators and the
      // stages behind them keep their values.
      exp_done_q  <= max_done_q || (exp_done_q && !out_load);
    end
  end

  // SCALING AND OUTPUT
  // g = rnd(C << 28, 30 - e), which covers both shift directions.
  logic [5:0] shift;
  gram_t gram_d;

  assign shift = 6'(30 - int'(exp_q));

  always_comb begin
    gram_d = '0;
    gram_d.job = mac_job_q;
    gram_d.exp = exp_q;
    for (int unsigned row = 0; row < Layers; row++) begin
      for (int unsigned col = 0; col < Layers; col++) begin
        logic signed [WideW-1:0] wide_re;
        logic signed [WideW-1:0] wide_im;
        logic signed [WideW-1:0] half;
        half = (shift == '0) ? '0 : (WideW'(1) <<< (shift - 1'b1));
        wide_re = ({{28{1'b0}}, load_q[row][col].re} <<< 28) + half;
        wide_im = ({{28{1'b0}}, load_q[row][col].im} <<< 28) + half;
        gram_d.g[row][col].re = GramW'(wide_re >>> shift);
        gram_d.g[row][col].im = GramW'(wide_im >>> shift);
      end
    end
  end

  assign out_load = exp_done_q && (!gram_valid_o || gram_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gram_valid_o <= 1'b0;
    end else if (out_load) begin
      gram_valid_o <= 1'b1;
    end else if (gram_ready_i) begin
      gram_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load) begin
      gram_o <= gram_d;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  gram_stable_a :
  assert property (@(posedge clk_i) disable iff (in_reset) gram_valid_o && !gram_ready_i |=> gram_valid_o && $stable(
      gram_o
  ))
  else $error("pra_gram: output changed while stalled");

  result_held_a :
  assert property (@(posedge clk_i) disable iff (in_reset) exp_done_q && !out_load |=> exp_done_q)
  else $error("pra_gram: result dropped while the output register was full");

  result_enters_empty_output_a :
  assert property (@(posedge clk_i) disable iff (in_reset) exp_done_q && !gram_valid_o |-> out_load)
  else $error("pra_gram: result waited in front of an empty output register");

  drain_while_pending_a :
  assert property (@(posedge clk_i) disable iff (in_reset) exp_done_q |-> (mac_state_q == MacDrain))
  else $error("pra_gram: MAC left its drain state with a result pending");

  logic [AddrW-1:0] row_addr;
  logic [AddrW-1:0] col_addr;
  assign row_addr = AddrW'((int'(read_q) * Layers + int'(row_q)) * Blocks + int'(block_q));
  assign col_addr = AddrW'((int'(read_q) * Layers + int'(col_q)) * Blocks + int'(block_q));

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_copy_sva
    read_copy_a :
    assert property (@(posedge clk_i) disable iff (in_reset) read_valid_q[copy] == issue
        && (!issue || read_addr_q[copy] == ((copy < Slices) ? row_addr : col_addr)))
    else $error("pra_gram: read copy %0d differs from the sequencer", copy);

    write_copy_a :
    assert property (@(posedge clk_i) disable iff (in_reset) write_valid_q[copy] == write_valid_q[0]
        && write_addr_q[copy] == write_addr_q[0])
    else $error("pra_gram: write copy %0d differs from copy 0", copy);
  end

  one_group_a :
  assert property (@(posedge clk_i) disable iff (in_reset) (mac_state_q == MacIdle) |-> !(|mac_valid_q))
  else $error("pra_gram: MAC started with a group in flight");
`endif

endmodule
