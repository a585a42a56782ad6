// Interpolator NCO, timing correction and Gardner loop of the eight carriers of a lane.
module sd_mf_loop
  import sd_pkg::*;
  import sd_mf_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  fir_item_t                                     i_fir,
    input  logic       [LANE_CHANNELS-1:0]                i_active,
    input  logic       [LANE_CHANNELS-1:0][SYM_INC_W-1:0] i_sym_inc,
    input  recip_t     [LANE_CHANNELS-1:0]                i_recip,
    input  shift_t     [LANE_CHANNELS-1:0]                i_kp_shift,
    input  shift_t     [LANE_CHANNELS-1:0]                i_ki_shift,
    input  tcorr_t                                        i_tcorr,
    input  done_item_t                                    i_done,
    output strobe_t                                       o_strobe,
    output logic                                          o_late_corr,
    output seq_t       [LANE_CHANNELS-1:0]                o_ticket,
    output sym_num_t   [LANE_CHANNELS-1:0]                o_next_sym
);

  typedef logic [LEVEL_EXP_W-1:0] level_exp_t;
  typedef logic [LEVEL_MANT_W-1:0] level_mant_t;

  localparam phase_t ONE = phase_t'(1) <<< POS_FRAC;
  localparam int unsigned STEP_SHIFT = POS_FRAC + 1 - 15;  // symbols 1.15 to half symbols 2.24
  localparam int unsigned STEP_INC_W = SYM_INC_W + 2;
  localparam int unsigned STEP_HIGH_W = STEP_INC_W - STEP_SHIFT;
  localparam int unsigned PROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned V_W = INTEG_W - V_SHIFT;
  localparam logic signed [TED_W-1:0] INTEG_MAX = TED_W'((64'd1 <<< (INTEG_W - 1)) - 1);
  localparam logic signed [TED_W-1:0] INTEG_MIN = -(TED_W'(1) <<< (INTEG_W - 1));
  localparam phase_t INC_MAX = ONE - 1;
  localparam phase_t INC_MIN = phase_t'(1);
  localparam int unsigned LEVEL_COUNT_W = LEVEL_LOG2 + 1;
  localparam logic [LEVEL_COUNT_W-1:0] LEVEL_LAST = LEVEL_COUNT_W'((1 << LEVEL_LOG2) - 1);

  // Normalized error e * 2^23 / P is formed as (e * r) << 16 >> exponent, where
  // r = 2^7 / mantissa, and saturates at |e / P| = 16.
  localparam int unsigned SCALED_W = TED_W + NORM_W;
  localparam int unsigned NORM_LIFT = 16;
  localparam int unsigned WIDE_W = SCALED_W + NORM_LIFT;
  localparam int unsigned NORM_ERR_W = 28;
  localparam int unsigned KICK_SHIFT = 2;  // proportional path, gain 2^-(kp+2) into half symbols
  localparam level_exp_t LEVEL_AMOUNT = level_exp_t'(NORM_LIFT + LEVEL_LOG2);

  // Interpolation offset over / sym_inc from the low bits of both
  localparam int unsigned OFS_W = SYM_INC_W;
  localparam int unsigned OFS_PROD_W = OFS_W + RECIP_W;
  localparam int unsigned OFS_DROP = POS_FRAC + RECIP_FRAC - FRAC_W;

  typedef logic signed [SAMPLE_W:0] diff_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TED_W-1:0] ted_t;
  typedef logic signed [INTEG_W-1:0] integ_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [NORM_ERR_W-1:0] norm_err_t;
  typedef logic signed [STEP_INC_W-1:0] step_inc_t;
  typedef logic [STEP_HIGH_W-1:0] step_high_t;
  typedef logic [4:0] gain_shift_t;

  // ---------------------------------------------------------------------------
  // PER-CARRIER STATE
  // ---------------------------------------------------------------------------
  // control
  logic run_r[LANE_CHANNELS];
  logic next_on_r[LANE_CHANNELS];
  sym_num_t next_sym_r[LANE_CHANNELS];
  loop_state_t state_r[LANE_CHANNELS];
  mark_state_t mark_r[LANE_CHANNELS];
  logic mark_cold_r[LANE_CHANNELS];
  epoch_t epoch_r[LANE_CHANNELS];
  logic [LEVEL_COUNT_W-1:0] level_count_r[LANE_CHANNELS];
  logic level_ready_r[LANE_CHANNELS];
  // datapath
  pos_t pos_r[LANE_CHANNELS];
  logic [SYM_INC_W-1:0] inc_r[LANE_CHANNELS];  // nominal rate plus integrator
  logic [SYM_INC_W-1:0] kick_inc_r[LANE_CHANNELS];  // rate plus pending phase kick
  logic kick_pend_r[LANE_CHANNELS];
  step_high_t step_high_r[LANE_CHANNELS];  // nominal rate minus the pending step, above the step's LSB
  integ_t integ_r[LANE_CHANNELS];  // level sum until the first update
  level_exp_t level_exp_r[LANE_CHANNELS];
  level_mant_t level_mant_r[LANE_CHANNELS];
  seq_t ticket_r[LANE_CHANNELS];
  sym_num_t end_r[LANE_CHANNELS];
  mf_cplx_t hist_r[LANE_CHANNELS][FARROW_TAPS-1];
  cplx_t prev_on_r[LANE_CHANNELS];
  cplx_t mid_r[LANE_CHANNELS];

  // ---------------------------------------------------------------------------
  // NCO STAGE
  // ---------------------------------------------------------------------------
  lane_ch_t ch;
  logic take;
  logic cold_start;
  logic warm_flag;
  logic running;
  logic use_step;
  phase_t pos;
  phase_t sum_nominal;
  phase_t sum_step;
  logic event_step;
  phase_t sum;
  logic strobe;
  logic fire;
  logic on_time;
  phase_t over;
  pos_t pos_new;
  logic seam;
  logic past_end;
  logic loop_on;
  logic measuring;
  logic measure;
  logic measure_last;
  logic go_hold;
  logic update;
  ted_kind_t kind;
  logic attach;
  mark_state_t mark_new;
  step_inc_t step_inc;

  assign ch = i_fir.carrier[LANE_CH_W-1:0];
  assign take = i_fir.valid;
  assign cold_start = take && i_fir.flag && i_fir.cold;
  assign warm_flag = take && i_fir.flag && !i_fir.cold;
  assign running = take && run_r[ch] && !cold_start;

  assign pos = phase_t'(pos_r[ch]);
  assign sum_nominal = pos + (kick_pend_r[ch] ? phase_t'(kick_inc_r[ch]) : phase_t'(inc_r[ch]));
  // The step has no bits below STEP_SHIFT, so the low bits are the nominal rate's
  assign step_inc = {step_high_r[ch], i_sym_inc[ch][STEP_SHIFT-1:0]};
  assign sum_step = pos + phase_t'(step_inc);
  assign use_step = state_r[ch] == LOOP_PEND && next_on_r[ch];
  assign event_step = use_step && (sum_nominal >= ONE || sum_step >= ONE);
  assign sum = event_step ? sum_step : sum_nominal;
  assign strobe = sum >= ONE;
  assign over = sum - ONE;
  assign pos_new = strobe ? POS_W'(over) : POS_W'(sum);

  assign fire = running && strobe;
  assign on_time = next_on_r[ch];
  assign seam = fire && on_time && (event_step || state_r[ch] == LOOP_DUE);
  assign past_end = sym_after(next_sym_r[ch], end_r[ch]);

  // The seam item opens the level measurement. Updates start once the
  // normalizer is written, so the first one never reads a stale level.
  assign loop_on = state_r[ch] == LOOP_LEVEL || state_r[ch] == LOOP_TRACK;
  assign measuring = state_r[ch] == LOOP_LEVEL && !level_count_r[ch][LEVEL_LOG2];
  assign measure = fire && on_time && !past_end && (seam || measuring);
  assign measure_last = measure && (seam ? '0 : level_count_r[ch]) == LEVEL_LAST;
  assign update = fire && on_time && !past_end
      && (state_r[ch] == LOOP_TRACK || (state_r[ch] == LOOP_LEVEL && level_ready_r[ch]));
  assign go_hold = fire && on_time && loop_on && past_end;

  always_comb begin
    kind = TED_NONE;
    if (measure_last) kind = TED_LEVEL_LAST;
    else if (measure) kind = TED_LEVEL;
    else if (update) kind = (state_r[ch] == LOOP_LEVEL) ? TED_FIRST : TED_UPDATE;
  end

  // Opening flag goes on the first strobe at or after the flagged sample
  always_comb begin
    attach   = 1'b0;
    mark_new = mark_r[ch];
    if (running) begin
      case (mark_r[ch])
        MARK_NEXT: begin
          attach   = strobe && over == '0;
          mark_new = attach ? MARK_IDLE : MARK_WAIT;
        end
        MARK_WAIT: begin
          attach   = strobe;
          mark_new = attach ? MARK_IDLE : MARK_WAIT;
        end
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // CORRECTIONS
  // ---------------------------------------------------------------------------
  tcorr_t tcorr_r;
  lane_ch_t corr_ch;
  sym_num_t sym_after_clock;
  logic corr_late;
  logic accept;
  logic [LANE_CHANNELS-1:0] restart;  // loop cleared, in-flight updates dropped

  assign corr_ch = tcorr_r.carrier[LANE_CH_W-1:0];
  assign sym_after_clock = next_sym_r[corr_ch] + sym_num_t'(fire && on_time && ch == corr_ch);
  assign corr_late = !i_active[corr_ch] || sym_after(sym_after_clock, tcorr_r.payload_end);
  assign accept = tcorr_r.valid && !corr_late;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tcorr_r.valid <= 1'b0;
      o_late_corr   <= 1'b0;
    end else begin
      tcorr_r.valid <= i_tcorr.valid;
      o_late_corr   <= tcorr_r.valid && corr_late;
    end
  end

  always_ff @(posedge i_clk) begin
    tcorr_r.carrier <= i_tcorr.carrier;
    tcorr_r.ticket <= i_tcorr.ticket;
    tcorr_r.step <= i_tcorr.step;
    tcorr_r.payload_end <= i_tcorr.payload_end;
  end

  always_comb begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      restart[c] = (accept && corr_ch == lane_ch_t'(c))
          || ((cold_start || go_hold) && ch == lane_ch_t'(c));
    end
  end

  // ---------------------------------------------------------------------------
  // LOOP FILTER PIPELINE
  // ---------------------------------------------------------------------------
  // Stage s holds the item of ted_valid_r[s]: 0 products, 1 error, 2 scale,
  // 3 gain shifts, 4 integrator, 5 rate or normalizer, 6 phase kick
  localparam int unsigned STAGES = 7;

  logic ted_valid_r[STAGES];
  lane_ch_t ted_ch_r[STAGES];
  epoch_t ted_epoch_r[STAGES];
  ted_kind_t ted_kind_r[STAGES];
  lane_ch_t done_ch;
  logic done_take;
  logic done_level;
  diff_t op_re_r;
  diff_t op_im_r;
  logic ted_level;
  diff_t mid_re;
  diff_t mid_im;
  prod_t prod_re_r;
  prod_t prod_im_r;
  ted_t ted_r;
  scaled_t scaled_r;
  level_exp_t exp_amount_r;
  norm_err_t norm_err_r;
  norm_err_t prop_r[2];
  integ_t integ_new_r;
  logic [NORM_W-1:0] norm;
  level_exp_t exp_amount;
  gain_shift_t kp_amount;
  gain_shift_t ki_amount;
  wide_t norm_wide;
  ted_t integ_base;
  ted_t integ_sum;
  phase_t inc_sum;
  phase_t kick_sum;
  logic [SYM_INC_W-1:0] inc_new;
  logic [SYM_INC_W-1:0] kick_new;
  logic [SYM_INC_W-1:0] kick_base;
  level_exp_t level_exp;
  level_mant_t level_mant;
  logic integ_write;
  logic inc_write;
  logic level_write;
  logic kick_write;
  logic kick_taken;

  assign done_ch = i_done.ch;
  assign done_take = i_done.valid && !i_done.mid && i_done.kind != TED_NONE;
  assign done_level = i_done.kind == TED_LEVEL || i_done.kind == TED_LEVEL_LAST;

  function automatic logic is_update(input ted_kind_t k);
    return k == TED_UPDATE || k == TED_FIRST;
  endfunction

  function automatic norm_err_t saturate(input wide_t x);
    logic [WIDE_W-NORM_ERR_W:0] top;
    top = x[WIDE_W-1:NORM_ERR_W-1];
    if (top == '0 || top == '1) return NORM_ERR_W'(x);
    return x[WIDE_W-1] ? {1'b1, {(NORM_ERR_W - 1) {1'b0}}} : {1'b0, {(NORM_ERR_W - 1) {1'b1}}};
  endfunction

  // Gardner error Re{mid * conj(on - previous on)}, positive when sampling
  // late, or |on|^2 for the level
  always_ff @(posedge i_clk) begin
    if (done_take) begin
      if (done_level) begin
        op_re_r <= diff_t'(i_done.data.re);
        op_im_r <= diff_t'(i_done.data.im);
      end else begin
        op_re_r <= diff_t'(i_done.data.re) - diff_t'(prev_on_r[done_ch].re);
        op_im_r <= diff_t'(i_done.data.im) - diff_t'(prev_on_r[done_ch].im);
      end
      ted_ch_r[0] <= done_ch;
      ted_epoch_r[0] <= i_done.epoch;
      ted_kind_r[0] <= i_done.kind;
    end
  end

  // The carrier's mid sample is read a clock after the on-time item. The next
  // mid item of that carrier writes it at the end of that clock at the earliest.
  assign ted_level = ted_kind_r[0] == TED_LEVEL || ted_kind_r[0] == TED_LEVEL_LAST;
  assign mid_re = ted_level ? op_re_r : diff_t'(mid_r[ted_ch_r[0]].re);
  assign mid_im = ted_level ? op_im_r : diff_t'(mid_r[ted_ch_r[0]].im);

  // Later stages load in every clock, as the operands hold between items.
  // The integrator sum keeps its enable, because it reads the integrator
  // that its own stage writes and would otherwise load twice per update.
  always_ff @(posedge i_clk) begin
    prod_re_r <= prod_t'(mid_re) * prod_t'(op_re_r);
    prod_im_r <= prod_t'(mid_im) * prod_t'(op_im_r);
    ted_r <= ted_t'(prod_re_r) + ted_t'(prod_im_r);
    scaled_r <= scaled_t'(ted_r) * scaled_t'({1'b0, norm});
    exp_amount_r <= exp_amount;
    norm_err_r <= saturate(norm_wide);
    if (ted_valid_r[4]) integ_new_r <= INTEG_W'(integ_sum);
    prop_r[0] <= norm_err_r >>> kp_amount;
    prop_r[1] <= prop_r[0];
    for (int s = 1; s < STAGES; s++) begin
      ted_ch_r[s] <= ted_ch_r[s-1];
      ted_epoch_r[s] <= ted_epoch_r[s-1];
      ted_kind_r[s] <= ted_kind_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) ted_valid_r[s] <= 1'b0;
    end else begin
      ted_valid_r[0] <= done_take;
      for (int s = 1; s < STAGES; s++) ted_valid_r[s] <= ted_valid_r[s-1];
    end
  end

  // Scale by the burst's level. A level item passes as |y|^2 / 2^LEVEL_LOG2.
  always_comb begin
    if (is_update(ted_kind_r[2])) begin
      norm = norm_recip(level_mant_r[ted_ch_r[2]]);
      exp_amount = level_exp_r[ted_ch_r[2]];
    end else begin
      norm = NORM_W'(1);
      exp_amount = LEVEL_AMOUNT;
    end
  end

  // Gains are read where they are used, as a carrier's settings hold while
  // its items are in the pipeline
  assign kp_amount = gain_shift_t'(i_kp_shift[ted_ch_r[4]]) + gain_shift_t'(KICK_SHIFT);
  assign ki_amount = is_update(ted_kind_r[4]) ? gain_shift_t'(i_ki_shift[ted_ch_r[4]]) : '0;

  assign norm_wide = (wide_t'(scaled_r) <<< NORM_LIFT) >>> exp_amount_r;

  // Integrator sets the rate. The proportional path is a one-off phase kick,
  // added to the rate of the carrier's next sample, because a held rate would
  // be overwritten by the next update before the carrier's next block arrives.
  assign kick_taken = running && ch == ted_ch_r[6] && kick_pend_r[ch];
  assign kick_base = (kick_pend_r[ted_ch_r[6]] && !kick_taken) ? kick_inc_r[ted_ch_r[6]]
      : inc_r[ted_ch_r[6]];

  always_comb begin
    integ_base = (ted_kind_r[4] == TED_FIRST) ? '0 : ted_t'(integ_r[ted_ch_r[4]]);
    integ_sum  = integ_base + ted_t'(norm_err_t'(norm_err_r >>> ki_amount));
    if (integ_sum > INTEG_MAX) integ_sum = INTEG_MAX;
    else if (integ_sum < INTEG_MIN) integ_sum = INTEG_MIN;
    inc_sum = phase_t'(i_sym_inc[ted_ch_r[5]]) + phase_t'(V_W'(integ_new_r >>> V_SHIFT));
    if (inc_sum > INC_MAX) inc_sum = INC_MAX;
    else if (inc_sum < INC_MIN) inc_sum = INC_MIN;
    inc_new  = SYM_INC_W'(inc_sum);
    kick_sum = phase_t'(kick_base) + phase_t'(prop_r[1]);
    if (kick_sum > INC_MAX) kick_sum = INC_MAX;
    else if (kick_sum < INC_MIN) kick_sum = INC_MIN;
    kick_new = SYM_INC_W'(kick_sum);
  end

  // Level sum to exponent and mantissa, by a leading-one search
  always_comb begin
    logic [INTEG_W-1:0] norm_sum;
    norm_sum = integ_new_r;
    level_exp[4] = norm_sum[31:16] != '0;
    if (!level_exp[4]) norm_sum = norm_sum << 16;
    level_exp[3] = norm_sum[31:24] != '0;
    if (!level_exp[3]) norm_sum = norm_sum << 8;
    level_exp[2] = norm_sum[31:28] != '0;
    if (!level_exp[2]) norm_sum = norm_sum << 4;
    level_exp[1] = norm_sum[31:30] != '0;
    if (!level_exp[1]) norm_sum = norm_sum << 2;
    level_exp[0] = norm_sum[31];
    if (!level_exp[0]) norm_sum = norm_sum << 1;
    level_mant = norm_sum[30-:LEVEL_MANT_W];
  end

  assign integ_write = ted_valid_r[4] && ted_epoch_r[4] == epoch_r[ted_ch_r[4]]
      && ted_kind_r[4] != TED_NONE;
  assign inc_write = ted_valid_r[5] && ted_epoch_r[5] == epoch_r[ted_ch_r[5]] && is_update(
      ted_kind_r[5]
  );
  assign level_write = ted_valid_r[5] && ted_epoch_r[5] == epoch_r[ted_ch_r[5]]
      && ted_kind_r[5] == TED_LEVEL_LAST;
  assign kick_write = ted_valid_r[6] && ted_epoch_r[6] == epoch_r[ted_ch_r[6]] && is_update(
      ted_kind_r[6]
  );

  // ---------------------------------------------------------------------------
  // STATE UPDATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        run_r[c] <= 1'b0;
        next_on_r[c] <= 1'b1;
        next_sym_r[c] <= '0;
        state_r[c] <= LOOP_HOLD;
        mark_r[c] <= MARK_IDLE;
        mark_cold_r[c] <= 1'b0;
        epoch_r[c] <= '0;
        level_count_r[c] <= '0;
      end
    end else begin
      if (cold_start) begin
        run_r[ch] <= 1'b1;
        next_on_r[ch] <= 1'b1;
        state_r[ch] <= LOOP_HOLD;
        mark_r[ch] <= MARK_NEXT;
        mark_cold_r[ch] <= 1'b1;
      end else if (running) begin
        if (fire) begin
          next_on_r[ch] <= !on_time;
          if (on_time) next_sym_r[ch] <= next_sym_r[ch] + 1'b1;
        end
        if (event_step && !strobe) state_r[ch] <= LOOP_DUE;
        else if (go_hold) state_r[ch] <= LOOP_HOLD;
        else if (seam) state_r[ch] <= LOOP_LEVEL;
        else if (update) state_r[ch] <= LOOP_TRACK;
        if (seam) level_count_r[ch] <= LEVEL_COUNT_W'(1);
        else if (measure) level_count_r[ch] <= level_count_r[ch] + 1'b1;
        mark_r[ch] <= warm_flag ? MARK_NEXT : mark_new;
        if (warm_flag) mark_cold_r[ch] <= 1'b0;
      end
      if (accept) state_r[corr_ch] <= LOOP_PEND;
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        if (restart[c]) epoch_r[c] <= epoch_r[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) level_ready_r[c] <= 1'b0;
    end else begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        if (restart[c]) level_ready_r[c] <= 1'b0;
        else if (level_write && ted_ch_r[5] == lane_ch_t'(c)) level_ready_r[c] <= 1'b1;
      end
    end
  end

  // NCO, history and correction registers
  always_ff @(posedge i_clk) begin
    if (take) begin
      hist_r[ch][0] <= i_fir.data;
      for (int k = 1; k < FARROW_TAPS - 1; k++) hist_r[ch][k] <= hist_r[ch][k-1];
    end
    if (cold_start) pos_r[ch] <= POS_W'(ONE - phase_t'(i_sym_inc[ch]));
    else if (running) pos_r[ch] <= pos_new;
    if (accept) begin
      ticket_r[corr_ch] <= tcorr_r.ticket;
      end_r[corr_ch] <= tcorr_r.payload_end;
      step_high_r[corr_ch] <= step_high_t'(i_sym_inc[corr_ch][SYM_INC_W-1:STEP_SHIFT])
          - step_high_t'(tcorr_r.step);
    end
    if (level_write) begin
      level_exp_r[ted_ch_r[5]]  <= level_exp;
      level_mant_r[ted_ch_r[5]] <= level_mant;
    end
  end

  // loop integrator and rate, cleared on every restart
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (restart[c]) begin
        integ_r[c] <= '0;
        inc_r[c]   <= i_sym_inc[c];
      end else begin
        if (integ_write && ted_ch_r[4] == lane_ch_t'(c)) integ_r[c] <= INTEG_W'(integ_sum);
        if (inc_write && ted_ch_r[5] == lane_ch_t'(c)) inc_r[c] <= inc_new;
        if (kick_write && ted_ch_r[6] == lane_ch_t'(c)) kick_inc_r[c] <= kick_new;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) kick_pend_r[c] <= 1'b0;
    end else begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        if (restart[c]) kick_pend_r[c] <= 1'b0;
        else if (kick_write && ted_ch_r[6] == lane_ch_t'(c)) kick_pend_r[c] <= 1'b1;
        else if (running && ch == lane_ch_t'(c)) kick_pend_r[c] <= 1'b0;
      end
    end
  end

  // Gardner sample memory
  always_ff @(posedge i_clk) begin
    if (i_done.valid) begin
      if (i_done.mid) mid_r[done_ch] <= i_done.data;
      else prev_on_r[done_ch] <= i_done.data;
    end
  end

  // ---------------------------------------------------------------------------
  // INTERPOLATION REQUEST
  // ---------------------------------------------------------------------------
  logic nco_valid_r;
  strobe_meta_t nco_meta_r;
  mf_cplx_t nco_oldest_r;
  logic [OFS_W-1:0] nco_over_r;
  logic nco_far_r;
  lane_ch_t nco_ch;
  logic [OFS_PROD_W-OFS_DROP-1:0] frac_top;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) nco_valid_r <= 1'b0;
    else nco_valid_r <= fire;
  end

  // The request keeps its enable, because the carrier's samples and phase
  // change with every filter output and only a strobe takes them.
  always_ff @(posedge i_clk) begin
    if (fire) begin
      nco_meta_r.carrier <= i_fir.carrier;
      nco_meta_r.mid <= !on_time;
      nco_meta_r.sym_low <= SYM_LOW_W'(on_time ? next_sym_r[ch] : next_sym_r[ch] - 1'b1);
      nco_meta_r.open <= attach;
      nco_meta_r.cold <= attach && mark_cold_r[ch];
      nco_meta_r.seam <= seam;
      nco_meta_r.kind <= kind;
      nco_meta_r.epoch <= epoch_r[ch];
      nco_oldest_r <= hist_r[ch][FARROW_TAPS-2];
      nco_over_r <= OFS_W'(over);
      nco_far_r <= over[PHASE_W-1:OFS_W] != '0;
    end
  end

  // Offset behind y[n-1] is over / increment, truncated. An instant before
  // y[n-2] lies in the past, so it is clamped and the strobe leaves at once.
  assign nco_ch = nco_meta_r.carrier[LANE_CH_W-1:0];
  assign frac_top = (OFS_PROD_W - OFS_DROP)'((OFS_PROD_W'(nco_over_r) * OFS_PROD_W'(i_recip[nco_ch]))
      >> OFS_DROP);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_strobe.valid <= 1'b0;
    else o_strobe.valid <= nco_valid_r;
  end

  // The strobe's history has shifted once by now, and only its oldest sample
  // had to be kept aside.
  always_ff @(posedge i_clk) begin
    o_strobe.meta <= nco_meta_r;
    for (int k = 0; k < FARROW_TAPS - 1; k++) o_strobe.taps[k] <= hist_r[nco_ch][k];
    o_strobe.taps[FARROW_TAPS-1] <= nco_oldest_r;
    if (nco_far_r || frac_top[OFS_PROD_W-OFS_DROP-1:FRAC_W] != '0) o_strobe.frac <= '1;
    else o_strobe.frac <= frac_top[FRAC_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // ITEM FIELDS FROM CARRIER STATE
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      o_ticket[c]   = ticket_r[c];
      o_next_sym[c] = next_sym_r[c];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  typedef logic [$clog2(FARROW_LATENCY+3)-1:0] age_t;
  localparam age_t SEAM_FLIGHT = age_t'(FARROW_LATENCY + 2);  // strobe to the output item

  logic [LANE_CHANNELS-1:0] seam_seen_r;
  seq_t seam_ticket_r[LANE_CHANNELS];
  age_t seam_age_r[LANE_CHANNELS];

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (!i_rst_n) seam_age_r[c] <= SEAM_FLIGHT;
      else if (seam && ch == lane_ch_t'(c)) seam_age_r[c] <= '0;
      else if (seam_age_r[c] != SEAM_FLIGHT) seam_age_r[c] <= seam_age_r[c] + 1'b1;
    end
  end

  // the seam item reads its ticket when it leaves sd_mf
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    accept |-> seam_age_r[corr_ch] == SEAM_FLIGHT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seam_seen_r <= '0;
    else if (seam) begin
      seam_seen_r[ch]   <= 1'b1;
      seam_ticket_r[ch] <= ticket_r[ch];
    end
  end

  // one correction per burst, and never a second while one is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tcorr_r.valid |-> !(state_r[corr_ch] inside {LOOP_PEND, LOOP_DUE}));

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tcorr.valid |-> i_tcorr.step <= 16'sh4000 && i_tcorr.step >= -16'sh4000);

  // step and updates only up to the payload end
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seam |-> !past_end && on_time);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) update |-> !sym_after(
      next_sym_r[ch], end_r[ch]
  ));

  // updates only after the level, levels only before the first update
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    inc_write |-> state_r[ted_ch_r[5]] == LOOP_TRACK && level_ready_r[ted_ch_r[5]]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) integ_write && !is_update(
      ted_kind_r[4]
  ) |-> state_r[ted_ch_r[4]] == LOOP_LEVEL);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    update |-> !measure && !(state_r[ch] == LOOP_LEVEL && !level_count_r[ch][LEVEL_LOG2]));

  // the level sum of 2^LEVEL_LOG2 items of at most 2^31 / 2^LEVEL_LOG2 stays positive
  assert property (@(posedge i_clk) disable iff (!i_rst_n) integ_write && !is_update(
      ted_kind_r[4]
  ) |-> !integ_sum[TED_W-1] && integ_sum <= INTEG_MAX);

  // seam only once per ticket
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seam |-> !(seam_seen_r[ch] && seam_ticket_r[ch] == ticket_r[ch]));

  // at a cold opening the flagged item is on time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire && attach && mark_cold_r[ch] |-> on_time && over == '0);

  // at most one strobe per sample needs an increment below one half symbol
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running |-> sum < (ONE <<< 2));

  // an on-time strobe is never negative past the half symbol
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fire |-> !over[PHASE_W-1]);
`endif

endmodule
