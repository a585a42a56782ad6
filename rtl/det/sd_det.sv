// Unique-word detector with segmented non-coherent correlators.
module sd_det
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  mf_item_t                        i_item,
    input  logic                            i_open,
    input  burst_desc_t                     i_desc,
    input  uw_entry_t   [   UW_ENTRIES-1:0] i_uw_table,
    input  logic        [LANE_CHANNELS-1:0] i_active,
    output detection_t                      o_det,
    output outcome_t                        o_miss,
    output det_note_t                       o_note
);

  localparam int unsigned STAGES = 8;
  localparam int unsigned SLOTS = 2;  // burst in its window and one waiting
  localparam int unsigned COUNT_W = 2;

  // ---------------------------------------------------------------------------
  // ENTRY
  // ---------------------------------------------------------------------------
  logic [LANE_CH_W-1:0] in_channel;
  logic in_accept;
  logic in_arm;
  logic [LANE_CH_W-1:0] open_channel;
  logic open_push;
  logic [OFFSET_W-1:0] in_position;
  logic [OFFSET_W-1:0] in_offset[SLOTS];
  logic [SLOTS-1:0] in_hit;
  det_ctrl_t in_ctrl;
  det_slot_t in_slot;
  det_chain_t in_chain;

  logic [COUNT_W-1:0] count_r[LANE_CHANNELS];  // slots with their opening symbol
  logic [LANE_CHANNELS-1:0] wait_r;  // next slot waits for its flagged item
  det_slot_t slot_r[LANE_CHANNELS][SLOTS];
  det_chain_t chain_r[LANE_CHANNELS];

  logic t_pop;
  logic [LANE_CH_W-1:0] t_channel;
  logic [LANE_CHANNELS-1:0] write_select;  // carrier of stage 8, one-hot
  logic unused_item_fields;  // seam and ticket serve sd_est
  logic unused_desc_fields;  // read by sd_tune and sd_mf, or by no unit after sd_btp

  assign unused_item_fields = ^{i_item.seam, i_item.ticket};
  assign unused_desc_fields = ^{
    i_desc.superframe,
    i_desc.entry,
    i_desc.bank,
    i_desc.cfg.enable,
    i_desc.cfg.nco_freq,
    i_desc.cfg.sym_period,
    i_desc.cfg.rolloff,
    i_desc.cfg.tim_kp_shift,
    i_desc.cfg.tim_ki_shift,
    i_desc.carrier[LANE_CH_W-1:0]
  };

  assign in_channel = i_item.carrier[LANE_CH_W-1:0];
  assign in_accept = i_item.valid && i_active[in_channel];
  assign in_arm = in_accept && i_item.open;

  // The descriptor enters at the tuner's opening, ahead of the flagged item
  // that gives the burst its opening symbol.
  assign open_channel = i_desc.carrier[LANE_CH_W-1:0];
  assign open_push = i_open && i_active[open_channel];
  assign in_position = {i_item.sym[S0_W-1:0], i_item.mid};

  // Correlate from the position before the window to the last one a search
  // can reach, so the metrics either side of any peak exist. A slot is
  // popped within six positions of its window end, so an item of its carrier
  // lies less than 2^S0_W half symbols after 2*s0 and the low bits of the
  // offset are exact (asserted).
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      in_offset[s] = in_position - {slot_r[in_channel][s].s0, 1'b0};
      in_hit[s] = (count_r[in_channel] > COUNT_W'(s)) && !in_offset[s][OFFSET_W-1] &&
          in_offset[s] >= OFFSET_W'(window_first(slot_r[in_channel][s].uw_length)) - 1'b1 &&
          in_offset[s] <= OFFSET_W'(window_last(slot_r[in_channel][s].uw_length,
                                                slot_r[in_channel][s].aperture)) +
          OFFSET_W'(SEARCH_SAMPLES + 1);
    end

    in_ctrl.channel = in_channel;
    in_ctrl.mid = i_item.mid;
    in_ctrl.sym = i_item.sym;
    in_ctrl.cold = i_item.open && i_item.cold;
    in_ctrl.compute = |in_hit;
    if (in_hit[0]) begin
      in_ctrl.uw_index = slot_r[in_channel][0].uw_index;
      in_ctrl.length   = slot_r[in_channel][0].uw_length;
    end else begin
      in_ctrl.uw_index = slot_r[in_channel][1].uw_index;
      in_ctrl.length   = slot_r[in_channel][1].uw_length;
    end

    in_slot.s0 = '0;
    in_slot.aperture = i_desc.aperture;
    in_slot.uw_index = i_desc.uw_index;
    in_slot.uw_length = i_desc.uw_length;
    in_slot.seq = i_desc.seq;
    in_slot.modulation = i_desc.modulation;
    in_slot.length_m1 = i_desc.length_m1;
    in_slot.car_kp_shift = i_desc.cfg.car_kp_shift;
    in_slot.car_ki_shift = i_desc.cfg.car_ki_shift;
    in_slot.win_tan = i_desc.cfg.win_tan;
    in_slot.win_track = i_desc.cfg.win_track;
    in_slot.llr6 = i_desc.cfg.llr6;

    in_chain.carrier_high = i_desc.carrier[CARRIER_W-1:LANE_CH_W];
    in_chain.sym_inc = i_desc.cfg.sym_inc;
  end

  // ---------------------------------------------------------------------------
  // DESCRIPTOR QUEUES
  // ---------------------------------------------------------------------------
  // A push from the tuner waits in the slot after the counted ones until the
  // flagged item arms it with its opening symbol. A pop moves slot 1 to the
  // head, and a push into a full queue is lost (asserted). The chain fields
  // are written by every push, because a warm opening carries the same ones
  // (sd_btp drops an entry with other chain settings as a plan conflict).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        logic push;
        logic arm;
        logic pop;
        push = open_push && open_channel == LANE_CH_W'(c) && !wait_r[c] &&
            (count_r[c] != COUNT_W'(SLOTS) || (t_pop && write_select[c]));
        arm  = in_arm && in_channel == LANE_CH_W'(c) && wait_r[c];
        pop  = t_pop && write_select[c];
        if (arm && !pop) begin
          count_r[c] <= count_r[c] + 1'b1;
        end else if (pop && !arm) begin
          count_r[c] <= count_r[c] - 1'b1;
        end
        if (push) begin
          wait_r[c] <= 1'b1;
        end else if (arm) begin
          wait_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      logic push;
      logic arm;
      logic pop;
      logic to_head;
      push = open_push && open_channel == LANE_CH_W'(c) && !wait_r[c];
      arm = in_arm && in_channel == LANE_CH_W'(c) && wait_r[c];
      pop = t_pop && write_select[c];
      to_head = count_r[c] == 2'd0 || (count_r[c] == 2'd1 && pop);
      if (pop) begin
        slot_r[c][0] <= slot_r[c][1];
      end
      if (push) begin
        chain_r[c] <= in_chain;
        if (to_head) begin
          slot_r[c][0] <= in_slot;
        end else if (count_r[c] == 2'd1 || pop) begin
          slot_r[c][1] <= in_slot;
        end
      end
      if (arm) begin
        if (to_head) begin
          slot_r[c][0].s0 <= i_item.sym[S0_W-1:0];
        end else begin
          slot_r[c][1].s0 <= i_item.sym[S0_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CONTROL PIPELINE
  // ---------------------------------------------------------------------------
  logic [STAGES:1] valid_r;
  det_ctrl_t ctrl_r[1:STAGES];
  logic [STAGES:1] compute;
  cplx_t data_r1;

  // HISTORY ENABLES
  // Decoded at the entry and registered once per group of 8 samples and phase,
  // so no flop drives more than one group of one phase. The row select is set
  // only for a correlated item, so the window stays at zero for the others.
  logic [LANE_CHANNELS-1:0][PHASES-1:0] in_load;
  logic [LANE_CHANNELS-1:0] in_clear;
  logic [LANE_CHANNELS-1:0][PHASES-1:0] in_select;
  logic [LANE_CHANNELS-1:0][PHASES-1:0] in_blank;
  logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] load_r;
  logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] clear_r;
  logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] select_r;
  logic [LANE_CHANNELS-1:0][PHASES-1:0] blank_r;

  always_comb begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      in_clear[c] = in_ctrl.cold && in_channel == LANE_CH_W'(c);
      for (int p = 0; p < PHASES; p++) begin
        in_load[c][p] = in_accept && in_channel == LANE_CH_W'(c) &&
            (in_ctrl.cold || i_item.mid == p[0]);
        in_select[c][p] = in_accept && in_ctrl.compute && !in_ctrl.cold &&
            in_channel == LANE_CH_W'(c) && i_item.mid == p[0];
        in_blank[c][p] = in_ctrl.cold && in_channel == LANE_CH_W'(c) && i_item.mid != p[0];
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    for (genvar p = 0; p < PHASES; p++) begin : g_phase
      logic [LANE_CHANNELS-1:0] load_d;
      logic [LANE_CHANNELS-1:0] select_d;
      logic [LANE_CHANNELS-1:0] load_q;
      logic [LANE_CHANNELS-1:0] clear_q;
      logic [LANE_CHANNELS-1:0] select_q;

      always_comb begin
        for (int c = 0; c < LANE_CHANNELS; c++) begin
          load_d[c] = in_load[c][p];
          select_d[c] = in_select[c][p];
          load_r[g][c][p] = load_q[c];
          clear_r[g][c][p] = clear_q[c];
          select_r[g][c][p] = select_q[c];
        end
      end

      sd_reg_copy #(
          .WIDTH(3 * LANE_CHANNELS)
      ) u_enable (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    ({load_d, in_clear, select_d}),
          .o_q    ({load_q, clear_q, select_q})
      );
    end
  end

  sd_reg_copy #(
      .WIDTH(LANE_CHANNELS * PHASES)
  ) u_blank (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (in_blank),
      .o_q    (blank_r)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], in_accept};
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_accept) begin
      ctrl_r[1] <= in_ctrl;
      data_r1   <= i_item.data;
    end
    for (int k = 2; k <= STAGES; k++) begin
      if (valid_r[k-1]) begin
        ctrl_r[k] <= ctrl_r[k-1];
      end
    end
  end

  always_comb begin
    for (int k = 1; k <= STAGES; k++) begin
      compute[k] = valid_r[k] && ctrl_r[k].compute;
    end
  end

  // STAGE ENABLES
  // compute[k] equals compute[k-1] one clock earlier, so the datapath registers
  // of each stage load from registered copies of it.
  logic [STAGES:2][ENABLE_COPIES-1:0] enable_r;

  for (genvar i = 0; i < ENABLE_COPIES; i++) begin : g_enable
    logic [STAGES:2] enable_q;

    always_comb begin
      for (int k = 2; k <= STAGES; k++) begin
        enable_r[k][i] = enable_q[k];
      end
    end

    sd_reg_copy #(
        .WIDTH(STAGES - 1)
    ) u_enable (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (compute[STAGES-1:1]),
        .o_q    (enable_q)
    );
  end

  // CARRIER SELECTS
  // Stages 7 and 8 read per-carrier state by AND-OR from registered one-hot
  // copies of their item's carrier, decoded one stage earlier.
  localparam int unsigned STATE_SELECT = 0;  // queue and search state
  localparam int unsigned HEAD_SELECT = 1;  // head descriptor, 4 copies
  localparam int unsigned BEST_SELECT = 5;  // best position, 4 copies
  localparam int unsigned WRITE_SELECT = 9;
  localparam int unsigned SELECTS = 10;
  localparam int unsigned HEAD_COPIES = BEST_SELECT - HEAD_SELECT;

  logic [LANE_CHANNELS-1:0] product_select;  // stage 7
  logic [SELECTS-1:0][LANE_CHANNELS-1:0] select8;

  sd_reg_copy #(
      .WIDTH(LANE_CHANNELS)
  ) u_product_select (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (onehot_of(valid_r[6], ctrl_r[6].channel)),
      .o_q    (product_select)
  );

  for (genvar i = 0; i < SELECTS; i++) begin : g_select
    sd_reg_copy #(
        .WIDTH(LANE_CHANNELS)
    ) u_select (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (onehot_of(valid_r[7], ctrl_r[7].channel)),
        .o_q    (select8[i])
    );
  end

  assign write_select = select8[WRITE_SELECT];

  // ---------------------------------------------------------------------------
  // SCALE, HISTORY, POWER AND CORRELATION
  // ---------------------------------------------------------------------------
  det_cplx_t sample_s1;
  det_cplx_t sample_s2;
  det_cplx_t [LENGTHS-1:0] leaving_s2;
  logic [POWER_W-1:0] power_s4;
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_re_s4;
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_im_s4;
  logic [METRIC_W-1:0] metric_s7;

  sd_det_scale u_scale (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (valid_r[1]),
      .i_channel(ctrl_r[1].channel),
      .i_cold   (ctrl_r[1].cold),
      .i_data   (data_r1),
      .o_sample (sample_s1)
  );

  sd_det_corr u_corr (
      .i_clk        (i_clk),
      .i_s1_load    (load_r),
      .i_s1_clear   (clear_r),
      .i_s1_select  (select_r),
      .i_s1_blank   (blank_r),
      .i_s1_valid   (valid_r[1]),
      .i_s1_sample  (sample_s1),
      .i_enable     (enable_r[6:2]),
      .i_uw_table   (i_uw_table),
      .i_s2_uw_index(ctrl_r[2].uw_index),
      .i_s2_length  (ctrl_r[2].length),
      .i_s3_length  (ctrl_r[3].length),
      .o_s2_sample  (sample_s2),
      .o_s2_leaving (leaving_s2),
      .o_s4_seg_re  (seg_re_s4),
      .o_s4_seg_im  (seg_im_s4),
      .o_s7_metric  (metric_s7)
  );

  sd_det_power u_power (
      .i_clk       (i_clk),
      .i_s2_valid  (valid_r[2]),
      .i_s2_sample (sample_s2),
      .i_s2_leaving(leaving_s2),
      .i_s3_valid  (valid_r[3]),
      .i_s3_compute(ctrl_r[3].compute),
      .i_s3_channel(ctrl_r[3].channel),
      .i_s3_mid    (ctrl_r[3].mid),
      .i_s3_cold   (ctrl_r[3].cold),
      .i_s3_length (ctrl_r[3].length),
      .o_s4_power  (power_s4)
  );

  // ---------------------------------------------------------------------------
  // STAGES 5 TO 8
  // ---------------------------------------------------------------------------
  logic [POWER_W-1:0] power_r[5:STAGES];
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_re_r[5:STAGES];
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_im_r[5:STAGES];
  logic [METRIC_W-1:0] metric_s8;
  logic [TN_W-1:0] tn_s7;
  logic [THRESH_PROD_W-1:0] thresh_prod_s8;
  logic [CROSS_W-1:0] new_by_best_s8;  // C_new * P_best
  logic [CROSS_W-1:0] best_by_new_s8;  // C_best * P_new
  logic [CROSS_W-1:0] new_by_prev_s8;  // against the item that was in stage 8
  logic [CROSS_W-1:0] prev_by_new_s8;
  logic forward_r;  // the item ahead set the best of this carrier

  logic [METRIC_W-1:0] best_metric_r[LANE_CHANNELS];
  logic [POWER_W-1:0] best_power_r[LANE_CHANNELS];
  logic t_set_best;

  always_ff @(posedge i_clk) begin
    if (enable_r[4][0]) begin
      power_r[5] <= power_s4;
    end
    for (int k = 6; k <= STAGES; k++) begin
      if (enable_r[k-1][0]) begin
        power_r[k] <= power_r[k-1];
      end
    end
    for (int j = 0; j < MAX_SEGS; j++) begin
      if (enable_r[4][j%ENABLE_COPIES]) begin
        seg_re_r[5][j] <= seg_re_s4[j];
        seg_im_r[5][j] <= seg_im_s4[j];
      end
      for (int k = 6; k <= STAGES; k++) begin
        if (enable_r[k-1][j%ENABLE_COPIES]) begin
          seg_re_r[k][j] <= seg_re_r[k-1][j];
          seg_im_r[k][j] <= seg_im_r[k-1][j];
        end
      end
    end
  end

  // THRESHOLD SCALE
  localparam int unsigned PASS_W = (THRESH_PROD_W > METRIC_W + THRESH_FRAC) ? THRESH_PROD_W :
      METRIC_W + THRESH_FRAC;

  // C >= T * L * P with T in 4.12 and L = 16 * segments is 256 * C >= T * segments * P.
  always_ff @(posedge i_clk) begin
    if (enable_r[6][1]) begin
      tn_s7 <= TN_W'(i_uw_table[ctrl_r[6].uw_index].threshold) *
          TN_W'(segments_of(held_length(ctrl_r[6].length)));
    end
    if (enable_r[7][0]) begin
      metric_s8 <= metric_s7;
    end
  end

  // PRODUCTS
  // The best of a carrier can change in the clock before its next item reaches
  // stage 8, so that item is also compared with the one ahead of it.
  logic [METRIC_W-1:0] product_metric;  // best of the stage-7 carrier
  logic [ POWER_W-1:0] product_power;

  always_comb begin
    product_metric = '0;
    product_power  = '0;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (product_select[c]) begin
        product_metric = product_metric | best_metric_r[c];
        product_power  = product_power | best_power_r[c];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (enable_r[7][0]) begin
      new_by_best_s8 <= CROSS_W'(metric_s7) * CROSS_W'(product_power);
    end
    if (enable_r[7][1]) begin
      best_by_new_s8 <= CROSS_W'(product_metric) * CROSS_W'(power_r[7]);
    end
    if (enable_r[7][2]) begin
      new_by_prev_s8 <= CROSS_W'(metric_s7) * CROSS_W'(power_r[8]);
    end
    if (enable_r[7][3]) begin
      prev_by_new_s8 <= CROSS_W'(metric_s8) * CROSS_W'(power_r[7]);
      thresh_prod_s8 <= THRESH_PROD_W'(tn_s7) * THRESH_PROD_W'(power_r[7]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_r <= 1'b0;
    end else begin
      forward_r <= valid_r[7] && valid_r[8] && ctrl_r[7].channel == ctrl_r[8].channel && t_set_best;
    end
  end

  // ---------------------------------------------------------------------------
  // THRESHOLD, WINDOW AND SEARCH
  // ---------------------------------------------------------------------------
  det_slot_t t_head;
  logic t_head_valid;
  logic [OFFSET_W-1:0] t_offset;
  logic [BOUND_W-1:0] t_first;
  logic [BOUND_W-1:0] t_last;
  logic t_after;
  logic t_in_window;
  logic t_closed;
  logic t_pass;
  logic t_searching;
  logic [SEARCH_COUNT_W-1:0] t_count;
  logic t_greater;
  logic t_start;
  logic t_step;
  logic t_better;
  logic t_done;
  logic t_miss;
  logic [METRIC_W-1:0] t_late;

  logic [LANE_CHANNELS-1:0] search_r;
  logic [SEARCH_COUNT_W-1:0] search_count_r[LANE_CHANNELS];
  logic [LANE_CHANNELS-1:0] late_pending_r;  // best was set by the previous position
  sym_num_t best_sym_r[LANE_CHANNELS];
  logic [LANE_CHANNELS-1:0] best_mid_r;
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] best_seg_re_r[LANE_CHANNELS];
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] best_seg_im_r[LANE_CHANNELS];
  logic [METRIC_W-1:0] early_metric_r[LANE_CHANNELS];
  logic [METRIC_W-1:0] late_metric_r[LANE_CHANNELS];
  logic [METRIC_W-1:0] prev_metric_r[LANE_CHANNELS];

  localparam int unsigned SLOT_W = $bits(det_slot_t);
  localparam int unsigned HEAD_W = SLOT_W + $bits(det_chain_t);

  det_chain_t t_chain;

  logic head_queued;
  logic [SEARCH_COUNT_W-1:0] search_count;
  logic late_pending;
  logic [METRIC_W-1:0] late_metric;

  // STAGE-8 CARRIER STATE
  always_comb begin
    logic [HEAD_W-1:0] head;
    logic [HEAD_W-1:0] source;
    head = '0;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      source = {chain_r[c], slot_r[c][0]};
      for (int b = 0; b < HEAD_W; b++) begin
        head[b] = head[b] | (select8[HEAD_SELECT+b*HEAD_COPIES/HEAD_W][c] && source[b]);
      end
    end
    {t_chain, t_head} = head;

    head_queued = 1'b0;
    t_searching = 1'b0;
    search_count = '0;
    late_pending = 1'b0;
    late_metric = '0;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (select8[STATE_SELECT][c]) begin
        head_queued  = head_queued | (count_r[c] != '0);
        t_searching  = t_searching | search_r[c];
        search_count = search_count | search_count_r[c];
        late_pending = late_pending | late_pending_r[c];
        late_metric  = late_metric | late_metric_r[c];
      end
    end
  end

  assign t_channel = ctrl_r[STAGES].channel;
  assign t_head_valid = valid_r[STAGES] && head_queued;
  assign t_offset = {ctrl_r[STAGES].sym[S0_W-1:0], ctrl_r[STAGES].mid} - {t_head.s0, 1'b0};
  assign t_first = window_first(t_head.uw_length);
  assign t_last = window_last(t_head.uw_length, t_head.aperture);
  assign t_after = !t_offset[OFFSET_W-1];
  assign t_in_window = t_after && t_offset >= OFFSET_W'(t_first) && t_offset <= OFFSET_W'(t_last);
  assign t_closed = t_after && t_offset >= OFFSET_W'(t_last);
  assign t_pass = compute[STAGES] &&
      PASS_W'({metric_s8, THRESH_FRAC'(0)}) >= PASS_W'(thresh_prod_s8);
  assign t_count = search_count + 1'b1;
  assign t_greater = forward_r ? new_by_prev_s8 > prev_by_new_s8 : new_by_best_s8 > best_by_new_s8;

  assign t_start = t_head_valid && !t_searching && t_in_window && t_pass;
  assign t_miss = t_head_valid && !t_searching && !t_start && t_closed;
  assign t_step = t_head_valid && t_searching;
  assign t_better = t_step && t_count <= SEARCH_COUNT_W'(SEARCH_SAMPLES) && t_greater;
  assign t_set_best = t_start || t_better;
  assign t_done = t_step && ((t_count == SEARCH_COUNT_W'(SEARCH_SAMPLES) && !t_better) ||
                             t_count == SEARCH_COUNT_W'(SEARCH_SAMPLES + 1));
  assign t_pop = t_miss || t_done;
  assign t_late = late_pending ? metric_s8 : late_metric;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= '0;
      late_pending_r <= '0;
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        search_count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        if (write_select[c]) begin
          if (t_start) begin
            search_r[c] <= 1'b1;
            search_count_r[c] <= '0;
          end else if (t_step) begin
            search_r[c] <= !t_done;
            search_count_r[c] <= t_count;
          end
          if (t_start || t_step) begin
            late_pending_r[c] <= t_set_best;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (t_set_best && write_select[c]) begin
        best_sym_r[c] <= ctrl_r[STAGES].sym;
        best_mid_r[c] <= ctrl_r[STAGES].mid;
        best_seg_re_r[c] <= seg_re_r[STAGES];
        best_seg_im_r[c] <= seg_im_r[STAGES];
        best_metric_r[c] <= metric_s8;
        best_power_r[c] <= power_r[STAGES];
        early_metric_r[c] <= prev_metric_r[c];
      end
      if (t_step && write_select[c] && late_pending_r[c]) begin
        late_metric_r[c] <= metric_s8;
      end
      if (compute[STAGES] && write_select[c]) begin
        prev_metric_r[c] <= metric_s8;
      end
    end
  end

  // BEST OF THE STAGE-8 CARRIER
  sym_num_t peak_sym;
  logic peak_mid;
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] peak_seg_re;
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] peak_seg_im;
  logic [METRIC_W-1:0] peak_early;
  logic [METRIC_W-1:0] peak_metric;
  logic [POWER_W-1:0] peak_power;

  always_comb begin
    peak_sym = '0;
    peak_mid = 1'b0;
    peak_seg_re = '0;
    peak_seg_im = '0;
    peak_early = '0;
    peak_metric = '0;
    peak_power = '0;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (select8[BEST_SELECT][c]) begin
        peak_seg_re = peak_seg_re | best_seg_re_r[c];
        peak_mid = peak_mid | best_mid_r[c];
      end
      if (select8[BEST_SELECT+1][c]) begin
        peak_seg_im = peak_seg_im | best_seg_im_r[c];
      end
      if (select8[BEST_SELECT+2][c]) begin
        peak_sym   = peak_sym | best_sym_r[c];
        peak_early = peak_early | early_metric_r[c];
      end
      if (select8[BEST_SELECT+3][c]) begin
        peak_metric = peak_metric | best_metric_r[c];
        peak_power  = peak_power | best_power_r[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  // ---------------------------------------------------------------------------
  detection_t  det_r;
  outcome_t    miss_r;
  det_note_t   note_r;
  carrier_t    t_carrier;
  burst_desc_t t_desc;

  // The detection carries the descriptor fields that sd_est and the later
  // units read. The others are zero.
  assign t_carrier = {t_chain.carrier_high, t_channel};

  always_comb begin
    t_desc = '0;
    t_desc.seq = t_head.seq;
    t_desc.carrier = t_carrier;
    t_desc.modulation = t_head.modulation;
    t_desc.length_m1 = t_head.length_m1;
    t_desc.uw_index = t_head.uw_index;
    t_desc.uw_length = t_head.uw_length;
    t_desc.aperture = t_head.aperture;
    t_desc.cfg.sym_inc = t_chain.sym_inc;
    t_desc.cfg.car_kp_shift = t_head.car_kp_shift;
    t_desc.cfg.car_ki_shift = t_head.car_ki_shift;
    t_desc.cfg.win_tan = t_head.win_tan;
    t_desc.cfg.win_track = t_head.win_track;
    t_desc.cfg.llr6 = t_head.llr6;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      det_r.valid <= 1'b0;
    end else begin
      det_r.valid <= t_done;
    end
    if (t_done) begin
      det_r.open_sym <= ctrl_r[STAGES].sym - sym_num_t'(t_offset[OFFSET_W-1:1]);
      det_r.peak_sym <= peak_sym;
      det_r.peak_mid <= peak_mid;
      det_r.seg_re <= peak_seg_re;
      det_r.seg_im <= peak_seg_im;
      det_r.metric_early <= peak_early;
      det_r.metric_peak <= peak_metric;
      det_r.metric_late <= t_late;
      det_r.power <= peak_power;
      det_r.desc <= t_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      miss_r.valid <= 1'b0;
    end else begin
      miss_r.valid <= t_miss;
    end
    if (t_miss) begin
      miss_r.carrier <= t_carrier;
      miss_r.seq <= t_head.seq;
      miss_r.status <= STATUS_MISSED;
      miss_r.reason <= REASON_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      note_r.valid <= 1'b0;
    end else begin
      note_r.valid <= t_pop;
    end
    if (t_pop) begin
      note_r.carrier <= t_carrier;
      note_r.seq <= t_head.seq;
      note_r.detected <= t_done;
    end
  end

  assign o_det  = det_r;
  assign o_miss = miss_r;
  assign o_note = note_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [OFFSET_W-1:0] t_peak_offset;
  logic [7:0] opened_r[LANE_CHANNELS];
  logic [7:0] closed_r[LANE_CHANNELS];

  assign t_peak_offset = {best_sym_r[t_channel][S0_W-1:0], best_mid_r[t_channel]} -
      {t_head.s0, 1'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        opened_r[c] <= '0;
        closed_r[c] <= '0;
      end
    end else begin
      if (in_arm) begin
        opened_r[in_channel] <= opened_r[in_channel] + 1'b1;
      end
      if (t_pop) begin
        closed_r[t_channel] <= closed_r[t_channel] + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < LANE_CHANNELS; c++) begin : g_outcome_check
    a_open_bursts :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (opened_r[c] - closed_r[c]) <= 8'(SLOTS) && COUNT_W'(opened_r[c] - closed_r[c]) == count_r[c]);
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_push |-> count_r[open_channel] != COUNT_W'(SLOTS) || (t_pop && t_channel == open_channel));
  a_flag_before_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_push |-> !wait_r[open_channel]);
  a_open_before_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_arm |-> wait_r[in_channel]);
  a_cold_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_arm && in_ctrl.cold |-> count_r[in_channel] == '0 && !search_r[in_channel]);
  a_desc_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_arm |-> {chain_r[in_channel].carrier_high, in_channel} == i_item.carrier);
  a_chain_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      open_push && (count_r[open_channel] != '0 || wait_r[open_channel]) |->
      in_chain == chain_r[open_channel]);
  a_pass_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t_start |-> t_in_window && compute[STAGES]);
  a_search_computed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t_step |-> compute[STAGES] && t_after && t_offset <= OFFSET_W'(t_last) +
      OFFSET_W'(SEARCH_SAMPLES + 1));
  a_peak_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t_done |-> t_peak_offset >= OFFSET_W'(t_first) &&
      t_peak_offset <= OFFSET_W'(t_last) + OFFSET_W'(SEARCH_SAMPLES));
  a_pop_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t_pop |-> t_head_valid);

  // Full opening symbols, kept beside the low bits of the slots
  sym_num_t s0_full_r[LANE_CHANNELS][SLOTS];
  logic [POSITION_W-1:0] in_full_offset[SLOTS];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      logic arm;
      logic pop;
      arm = in_arm && in_channel == LANE_CH_W'(c) && wait_r[c];
      pop = t_pop && write_select[c];
      if (pop) begin
        s0_full_r[c][0] <= s0_full_r[c][1];
      end
      if (arm) begin
        if (count_r[c] == 2'd0 || (count_r[c] == 2'd1 && pop)) begin
          s0_full_r[c][0] <= i_item.sym;
        end else begin
          s0_full_r[c][1] <= i_item.sym;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      in_full_offset[s] = {i_item.sym, i_item.mid} - {s0_full_r[in_channel][s], 1'b0};
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_offset_check
    a_s0_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_accept && count_r[in_channel] > COUNT_W'(s) |->
        slot_r[in_channel][s].s0 == s0_full_r[in_channel][s][S0_W-1:0]);
    a_offset_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        in_accept && count_r[in_channel] > COUNT_W'(s) |->
        in_full_offset[s] < POSITION_W'(2 ** (OFFSET_W - 1)));
  end

  a_open_sym :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t_done |->
      ctrl_r[STAGES].sym - sym_num_t'(t_offset[OFFSET_W-1:1]) == s0_full_r[t_channel][0]);
  a_window_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (select_r & ~(load_r & ~clear_r)) == '0);
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_det.valid && o_miss.valid));
  a_note_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_note.valid == (o_det.valid || o_miss.valid) &&
      (o_note.valid -> o_note.detected == o_det.valid));
`endif

endmodule
