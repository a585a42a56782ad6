// Carrier tuner: NCO mixer and halfband decimation for one lane.
module sd_tune
  import sd_pkg::*;
  import sd_tune_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  chan_item_t                      i_chan,
    input  open_req_t                       i_open,
    input  logic        [LANE_CHANNELS-1:0] i_feed,
    input  logic        [LANE_CHANNELS-1:0] i_active,
    output tune_item_t                      o_item,
    output burst_desc_t                     o_desc
);

  localparam logic [BLOCK_W-1:0] DISPATCH_PHASE = BLOCK_W'(BLOCK - 1);
  localparam int unsigned OUT_PTR_W = $clog2(OUT_FIFO_DEPTH);

  // ---------------------------------------------------------------------------
  // SLOT TIMING
  // ---------------------------------------------------------------------------
  logic [BLOCK_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) phase_r <= '0;
    else phase_r <= phase_r + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // OPENINGS
  // ---------------------------------------------------------------------------
  logic [LANE_CH_W-1:0] open_ch;
  logic open_valid;

  assign open_ch = i_open.desc.carrier[LANE_CH_W-1:0];
  assign open_valid = i_open.valid;

  tune_desc_t [LANE_CHANNELS-1:0] desc_r;
  logic signed [LANE_CHANNELS-1:0][NCO_W-1:0] open_freq_r;  // NCO frequency of the first block
  logic [LANE_CHANNELS-1:0] cold_r;
  logic [LANE_CHANNELS-1:0] in_flight_r;
  logic out_pop;
  out_entry_t out_head;
  logic unused_desc_fields;

  assign unused_desc_fields = ^{
    i_open.desc.carrier[CARRIER_W-1:LANE_CH_W],
    i_open.desc.superframe,
    i_open.desc.entry,
    i_open.desc.bank,
    i_open.desc.cfg.enable
  };

  tune_desc_t open_desc;

  always_comb begin
    open_desc.seq = i_open.desc.seq;
    open_desc.modulation = i_open.desc.modulation;
    open_desc.length_m1 = i_open.desc.length_m1;
    open_desc.uw_index = i_open.desc.uw_index;
    open_desc.uw_length = i_open.desc.uw_length;
    open_desc.aperture = i_open.desc.aperture;
    open_desc.sym_period = i_open.desc.cfg.sym_period;
    open_desc.sym_inc = i_open.desc.cfg.sym_inc;
    open_desc.rolloff = i_open.desc.cfg.rolloff;
    open_desc.tim_kp_shift = i_open.desc.cfg.tim_kp_shift;
    open_desc.tim_ki_shift = i_open.desc.cfg.tim_ki_shift;
    open_desc.car_kp_shift = i_open.desc.cfg.car_kp_shift;
    open_desc.car_ki_shift = i_open.desc.cfg.car_ki_shift;
    open_desc.win_tan = i_open.desc.cfg.win_tan;
    open_desc.win_track = i_open.desc.cfg.win_track;
    open_desc.llr6 = i_open.desc.cfg.llr6;
  end

  always_ff @(posedge i_clk) begin
    if (open_valid) begin
      desc_r[open_ch] <= open_desc;
      open_freq_r[open_ch] <= i_open.desc.cfg.nco_freq;
      cold_r[open_ch] <= i_open.cold;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else begin
      if (out_pop && out_head.flag) in_flight_r[out_head.channel] <= 1'b0;
      if (open_valid) in_flight_r[open_ch] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // COLLECTION
  // ---------------------------------------------------------------------------
  logic ready_valid;
  logic [LANE_CH_W-1:0] ready_ch;
  logic ready_half;
  logic ready_init;
  logic dispatch;
  logic read_start;
  logic sample_valid;
  logic [BLOCK_W-1:0] sample_index;
  logic sample_flag;
  cplx_t sample_data;
  block_t [2:0] block_r;  // slots n, n-1, n-2

  assign dispatch   = (phase_r == DISPATCH_PHASE) && ready_valid;
  assign read_start = (phase_r == BLOCK_W'(T_SAMPLE_READ - 1)) && block_r[0].valid;

  sd_tune_collect u_collect (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_chan         (i_chan),
      .i_take_en      (i_feed & i_active),
      .i_open_valid   (open_valid),
      .i_open_channel (open_ch),
      .i_open_cold    (i_open.cold),
      .i_open_decim   (decim_of(i_open.desc.cfg.sym_period)),
      .i_open_late    (i_open.late),
      .i_pop          (dispatch),
      .o_ready_valid  (ready_valid),
      .o_ready_channel(ready_ch),
      .o_ready_half   (ready_half),
      .o_ready_init   (ready_init),
      .i_read_start   (read_start),
      .i_read_channel (block_r[0].channel),
      .i_read_half    (block_r[0].half),
      .o_sample_valid (sample_valid),
      .o_sample_index (sample_index),
      .o_sample_flag  (sample_flag),
      .o_sample_data  (sample_data)
  );

  // ---------------------------------------------------------------------------
  // DISPATCH
  // ---------------------------------------------------------------------------
  // Rate settings take effect with the block that holds a cold marker, so
  // blocks of the previous burst still in the queue keep theirs.
  logic signed [LANE_CHANNELS-1:0][NCO_W-1:0] freq_r;
  logic [LANE_CHANNELS-1:0][DECIM_W-1:0] decim_r;
  logic [LANE_CHANNELS-1:0] live_r;  // state initialized since reset
  logic [LANE_CHANNELS-1:0][SEQ_TAG_W-1:0] seq_r;  // blocks per carrier, for order checks
  block_t next_block;

  always_comb begin
    next_block.valid = 1'b1;
    next_block.channel = ready_ch;
    next_block.half = ready_half;
    next_block.init = ready_init || !live_r[ready_ch];
    next_block.seq = seq_r[ready_ch];
    if (ready_init) begin
      next_block.decim = decim_of(desc_r[ready_ch].sym_period);
      next_block.freq  = open_freq_r[ready_ch];
    end else begin
      next_block.decim = decim_r[ready_ch];
      next_block.freq  = freq_r[ready_ch];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decim_r <= '0;
      freq_r  <= '0;
      live_r  <= '0;
      seq_r   <= '0;
    end else begin
      if (dispatch && ready_init) begin
        decim_r[ready_ch] <= next_block.decim;
        freq_r[ready_ch]  <= next_block.freq;
      end
      if (dispatch) begin
        live_r[ready_ch] <= 1'b1;
        seq_r[ready_ch]  <= seq_r[ready_ch] + 1'b1;
      end
    end
  end

  // Slot history; the fields of an empty slot keep their old values
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < 3; i++) block_r[i].valid <= 1'b0;
    end else if (phase_r == DISPATCH_PHASE) begin
      if (dispatch) block_r[0] <= next_block;
      else block_r[0].valid <= 1'b0;
      for (int i = 1; i < 3; i++) begin
        if (block_r[i-1].valid) block_r[i] <= block_r[i-1];
        else block_r[i].valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MIXER
  // ---------------------------------------------------------------------------
  sample_tag_t mix_tag;
  hb_entry_t   mix_entry;
  nco_block_t  mix_block;

  always_comb begin
    mix_block.valid = block_r[0].valid;
    mix_block.channel = block_r[0].channel;
    mix_block.decim = block_r[0].decim;
    mix_block.freq = block_r[0].freq;
    mix_block.seq = block_r[0].seq;
  end

  sd_tune_mix u_mix (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_phase       (phase_r),
      .i_block       (mix_block),
      .i_block_init  (block_r[0].init),
      .i_sample_valid(sample_valid),
      .i_sample_index(sample_index),
      .i_sample_flag (sample_flag),
      .i_sample_data (sample_data),
      .o_tag         (mix_tag),
      .o_entry       (mix_entry)
  );

  // ---------------------------------------------------------------------------
  // HALFBAND STAGES
  // ---------------------------------------------------------------------------
  localparam int unsigned PLAN_SLOT[STAGES] = '{0, 0, 1, 2};

  logic mac_valid;
  logic [1:0] mac_stage;
  logic mac_final;
  sample_tag_t mac_tag;
  hb_entry_t mac_entry;
  cplx_t mac_data;

  logic [STAGES-1:0] stage_req;
  sample_tag_t [STAGES-1:0] stage_tag;
  hb_window_t [STAGES-1:0] stage_window;
  logic [STAGES-1:0] stage_in_valid;
  logic [STAGES-1:0] stage_in_odd;
  sample_tag_t [STAGES-1:0] stage_in_tag;
  hb_entry_t [STAGES-1:0] stage_in_entry;
  stage_plan_t [STAGES-1:0] stage_plan;

  // Stage 1 takes the mixer output, later stages the engine results
  always_comb begin
    stage_in_valid[0] = mix_tag.valid && (mix_tag.decim != '0);
    stage_in_odd[0]   = mix_tag.index[0];
    stage_in_tag[0]   = mix_tag;
    stage_in_entry[0] = mix_entry;
    for (int s = 1; s < STAGES; s++) begin
      stage_in_valid[s] = mac_valid && !mac_final && (mac_stage == 2'(s - 1));
      stage_in_odd[s]   = mac_tag.index[0];
      stage_in_tag[s]   = mac_tag;
      stage_in_entry[s] = mac_entry;
    end
  end

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    assign stage_plan[s].valid = block_r[PLAN_SLOT[s]].valid
        && (block_r[PLAN_SLOT[s]].decim > DECIM_W'(s));
    assign stage_plan[s].init = block_r[PLAN_SLOT[s]].init;
    assign stage_plan[s].channel = block_r[PLAN_SLOT[s]].channel;

    sd_tune_stage #(
        .WINDOW     (STAGE_WINDOW[s]),
        .LINE_ONLY  (s >= 2),
        .ISSUE_PHASE((s == 2) ? (T_S3_ISSUE % BLOCK) : (T_S4_ISSUE % BLOCK)),
        .OWN_PARITY (s == 3)
    ) u_stage (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_phase   (phase_r),
        .i_plan    (stage_plan[s]),
        .i_in_valid(stage_in_valid[s]),
        .i_in_odd  (stage_in_odd[s]),
        .i_in_tag  (stage_in_tag[s]),
        .i_in_entry(stage_in_entry[s]),
        .o_req     (stage_req[s]),
        .o_tag     (stage_tag[s]),
        .o_window  (stage_window[s])
    );
  end

  // ---------------------------------------------------------------------------
  // MAC ENGINE
  // ---------------------------------------------------------------------------
  // Stages issue in disjoint clocks of the slot, so the request is one-hot.
  logic issue;
  logic [1:0] issue_stage;
  sample_tag_t issue_tag;
  hb_window_t issue_window;

  always_comb begin
    issue = |stage_req;
    issue_stage = '0;
    issue_tag = stage_tag[0];
    issue_window = stage_window[0];
    for (int s = 1; s < STAGES; s++) begin
      if (stage_req[s]) begin
        issue_stage = 2'(s);
        issue_tag = stage_tag[s];
        issue_window = stage_window[s];
      end
    end
  end

  sd_tune_mac u_mac (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_issue (issue),
      .i_stage (issue_stage),
      .i_final (issue_tag.decim == DECIM_W'(issue_stage) + 1'b1),
      .i_tag   (issue_tag),
      .i_window(issue_window),
      .o_valid (mac_valid),
      .o_stage (mac_stage),
      .o_final (mac_final),
      .o_tag   (mac_tag),
      .o_entry (mac_entry),
      .o_data  (mac_data)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT QUEUE
  // ---------------------------------------------------------------------------
  // Blocks at d = 0 leave straight from the mixer and can meet engine results
  // of older blocks, so both go through a short queue.
  logic push_mac;
  logic push_mix;
  out_entry_t mac_out;
  out_entry_t mix_out;
  out_entry_t [OUT_FIFO_DEPTH-1:0] out_mem_r;
  logic [OUT_PTR_W-1:0] out_wr_r;
  logic [OUT_PTR_W-1:0] out_rd_r;
  logic [OUT_PTR_W:0] out_count_r;

  assign push_mac = mac_valid && mac_final;
  assign push_mix = mix_tag.valid && (mix_tag.decim == '0);
  assign out_pop  = out_count_r != '0;
  assign out_head = out_mem_r[out_rd_r];

  always_comb begin
    mac_out.channel = mac_tag.channel;
    mac_out.flag = mac_entry.flag;
    mac_out.seq = mac_tag.seq;
    mac_out.index = mac_tag.index;
    mac_out.data = mac_data;
    mix_out.channel = mix_tag.channel;
    mix_out.flag = mix_entry.flag;
    mix_out.seq = mix_tag.seq;
    mix_out.index = mix_tag.index;
    mix_out.data.re = round_out(mix_entry.re);
    mix_out.data.im = round_out(mix_entry.im);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_wr_r <= '0;
      out_rd_r <= '0;
      out_count_r <= '0;
    end else begin
      out_wr_r <= out_wr_r + OUT_PTR_W'(push_mac) + OUT_PTR_W'(push_mix);
      out_rd_r <= out_rd_r + OUT_PTR_W'(out_pop);
      out_count_r <= out_count_r + (OUT_PTR_W + 1)'(push_mac) + (OUT_PTR_W + 1)'(push_mix)
          - (OUT_PTR_W + 1)'(out_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_mac) out_mem_r[out_wr_r] <= mac_out;
    if (push_mix) out_mem_r[out_wr_r+OUT_PTR_W'(push_mac)] <= mix_out;
  end

  function automatic sample_t round_out(input hb_t value);
    logic signed [HB_W:0] biased;
    logic signed [HB_W:0] rounded;
    biased  = {value[HB_W-1], value} + (HB_W + 1)'(1);
    rounded = biased >>> 1;
    if (rounded > (HB_W + 1)'(32767)) return 16'sh7fff;
    if (rounded < -(HB_W + 1)'(32768)) return 16'sh8000;
    return sample_t'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  tune_item_t item_r;
  logic [LANE_CH_W-1:0] item_ch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_r.valid <= 1'b0;
    end else begin
      item_r.valid <= out_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (out_pop) begin
      item_r.carrier <= {1'(LANE), out_head.channel};
      item_r.open <= out_head.flag;
      item_r.cold <= out_head.flag && cold_r[out_head.channel];
      item_r.data <= out_head.data;
    end
  end

  // The descriptor is read from the carrier's own register while the marker
  // is at the output. The next opening of that carrier can only be requested
  // once the marker has left the queue, so it writes the register one clock
  // later at the earliest.
  assign item_ch = item_r.carrier[LANE_CH_W-1:0];
  assign o_item  = item_r;
  assign o_desc  = burst_desc_of(desc_r[item_ch], item_r.carrier);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_open_this_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_valid |-> (i_open.desc.carrier[CARRIER_W-1] == 1'(LANE))
      && (i_open.desc.carrier != carrier_t'(UNUSED_CARRIER)))
  else $error("tune lane %0d: opening for carrier %0d", LANE, i_open.desc.carrier);

  // One marker per carrier in the tuner at a time
  a_open_not_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_valid |-> !in_flight_r[open_ch])
  else $error("tune: opening for carrier %0d while its marker is in flight", open_ch);

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(stage_req));

  a_out_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_count_r + (OUT_PTR_W + 1)'(push_mac) + (OUT_PTR_W + 1)'(push_mix)
      <= (OUT_PTR_W + 1)'(OUT_FIFO_DEPTH) + (OUT_PTR_W + 1)'(out_pop));

  a_item_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_item.valid));

  // Items of one carrier leave in time order
  logic [LANE_CHANNELS-1:0] order_seen_r;
  logic [LANE_CHANNELS-1:0][SEQ_TAG_W-1:0] order_seq_r;
  logic [LANE_CHANNELS-1:0][BLOCK_W-1:0] order_index_r;
  logic [SEQ_TAG_W-1:0] order_step;

  assign order_step = out_head.seq - order_seq_r[out_head.channel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_seen_r <= '0;
    end else if (out_pop) begin
      order_seen_r[out_head.channel]  <= 1'b1;
      order_seq_r[out_head.channel]   <= out_head.seq;
      order_index_r[out_head.channel] <= out_head.index;
    end
  end

  a_carrier_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (out_pop && order_seen_r[out_head.channel]) |->
      ((order_step == '0) && (out_head.index > order_index_r[out_head.channel]))
      || ((order_step != '0) && !order_step[SEQ_TAG_W-1]))
  else $error("tune: carrier %0d item out of order", out_head.channel);

  // Blocks start on slot boundaries only
  a_dispatch_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dispatch |-> phase_r == DISPATCH_PHASE);
`endif

endmodule
