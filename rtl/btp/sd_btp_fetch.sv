// Per-carrier plan pointers, entry prefetch with time conversion, and due selection.
module sd_btp_fetch
  import sd_pkg::*;
  import sd_btp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_run,
    input time_t i_time_ahead,  // time base plus 2
    input logic i_decide,
    input logic [SF_W-1:0] i_dec_sf,
    input sf_info_t [SF_TAGS-1:0] i_sf_table,
    input logic i_strobe_error,
    // banks
    input segment_t [1:0][PLAN_CARRIERS-1:0] i_seg,
    input logic [1:0][PLAN_CARRIERS-1:0] i_enable,
    input logic i_port_busy,
    output logic o_rd_en,
    output logic o_rd_bank,
    output logic [ENTRY_W-1:0] o_rd_entry,
    input stored_entry_t [1:0] i_rd_data,
    output logic o_cfg_rd,
    output carrier_t o_cfg_carrier,
    input logic [CFG_WORD_W-1:0] i_cfg_data,
    input uw_entry_t [UW_ENTRIES-1:0] i_uw_table,
    // previous burst of each carrier
    input time_t [PLAN_CARRIERS-1:0] i_last_end,
    input logic [PLAN_CARRIERS-1:0] i_last_valid,
    input chain_cfg_t [PLAN_CARRIERS-1:0] i_chain,
    // due entry
    output cand_t o_cand,
    output logic o_plan_error
);

  localparam int unsigned STAGES = 8;  // read request to slot check
  localparam int unsigned HALF_W = 26;  // low half of the 52-bit sums
  localparam int unsigned WHOLE_W = PROD_S_W + 1 - FRAC_W;  // clocks from t_sf, signed
  localparam int unsigned TIME_HALF_W = TIME_W / 2;
  localparam int unsigned NEED_FX_W = PROD_L_W;
  localparam int unsigned LOW_FX_W = PROD_L_W + 2;

  // ---------------------------------------------------------------------------
  // POINTERS AND SLOTS
  // ---------------------------------------------------------------------------
  ptr_state_t [PLAN_CARRIERS-1:0] state_r;
  ptr_t [PLAN_CARRIERS-1:0] ptr_r;
  slot_t [PLAN_CARRIERS-1:0] slot_r;
  time_t [PLAN_CARRIERS-1:0] open_r;  // read in parallel by the due test
  time_t [PLAN_CARRIERS-1:0] start_r;  // read one at a time by the scan

  logic [STAGES:1] valid_r;
  carrier_t [STAGES:1] stage_carrier_r;
  logic [STAGES:1][PLAN_CARRIERS-1:0] stage_hot_r;  // one-hot copies of the carrier
  logic [STAGES:1][SF_TAG_W-1:0] stage_tag_r;
  logic [STAGES:1][COUNT_W-1:0] stage_left_r;

  // ---------------------------------------------------------------------------
  // JOB SELECTION
  // ---------------------------------------------------------------------------
  // The lowest carrier that asks for its next entry is picked one clock
  // ahead, with its pointer, so the pointer arithmetic and the RAM address
  // start from registers.
  logic [PLAN_CARRIERS-1:0] adv_bits;
  logic [PLAN_CARRIERS-1:0] pick_hot;
  logic pick_valid_r;
  carrier_t pick_carrier_r;
  ptr_t pick_ptr_r;

  logic job;
  carrier_t job_carrier;
  ptr_t job_ptr;
  ptr_t job_ptr_nxt;
  ptr_state_t job_state_nxt;
  logic [COUNT_W-1:0] job_errors;
  logic [SF_W-1:0] enter_sf;
  logic enter_bank;
  segment_t enter_seg;
  logic enter_enable;

  assign job_carrier = pick_carrier_r;
  assign job_ptr = pick_ptr_r;
  assign job = pick_valid_r && i_run && !i_port_busy && state_r[plan_slot(job_carrier)] == PTR_ADV;

  always_comb begin
    pick_hot = '0;
    for (int c = PLAN_CARRIERS - 1; c >= 0; c--) begin
      adv_bits[c] = state_r[c] == PTR_ADV && !(job && job_carrier == plan_carrier(c));
    end
    for (int c = PLAN_CARRIERS - 1; c >= 0; c--) begin
      if (adv_bits[c]) begin
        pick_hot = PLAN_CARRIERS'(1) << c;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
    end else begin
      pick_valid_r <= |adv_bits && i_run;
    end
  end

  always_ff @(posedge i_clk) begin
    carrier_t carrier;
    ptr_t ptr;
    carrier = '0;
    ptr = '0;
    for (int c = 0; c < PLAN_CARRIERS; c++) begin
      if (pick_hot[c]) begin
        carrier = plan_carrier(c);
      end
      ptr = ptr | (pick_hot[c] ? ptr_r[c] : '0);
    end
    pick_carrier_r <= carrier;
    pick_ptr_r <= ptr;
  end

  always_comb begin
    enter_sf = job_ptr.superframe + 1'b1;
    enter_bank = i_sf_table[enter_sf[SF_TAG_W-1:0]].bank;
    enter_seg = i_seg[enter_bank][plan_slot(job_carrier)];
    enter_enable = i_enable[enter_bank][plan_slot(job_carrier)];

    job_ptr_nxt = job_ptr;
    job_state_nxt = PTR_ADV;
    job_errors = '0;
    o_rd_en = 1'b0;
    o_rd_bank = job_ptr.bank;
    o_rd_entry = job_ptr.entry + 1'b1;

    if (job_ptr.left != '0) begin
      // next entry of the same superframe
      job_ptr_nxt.entry = job_ptr.entry + 1'b1;
      job_ptr_nxt.left = job_ptr.left - 1'b1;
      job_state_nxt = PTR_BUSY;
      o_rd_en = job;
    end else if (job_ptr.superframe == i_dec_sf) begin
      job_state_nxt = i_decide ? PTR_ADV : PTR_WAIT;
    end else begin
      // first entry of the next decided superframe
      job_ptr_nxt.superframe = enter_sf;
      job_ptr_nxt.bank = enter_bank;
      job_ptr_nxt.left = '0;
      if (job_carrier == carrier_t'(UNUSED_CARRIER)) begin
        job_errors = enter_seg.count;
      end else if (enter_seg.count != '0 && enter_enable) begin
        job_ptr_nxt.entry = enter_seg.first;
        job_ptr_nxt.left = enter_seg.count - 1'b1;
        job_state_nxt = PTR_BUSY;
        o_rd_en = job;
        o_rd_bank = enter_bank;
        o_rd_entry = enter_seg.first;
      end
    end
  end

  // settings of the entry's bank, word 0 now and word 1 in the next clock
  assign o_cfg_rd = o_rd_en;
  assign o_cfg_carrier = job_carrier;

  // ---------------------------------------------------------------------------
  // DECODE AND FACTORS
  // ---------------------------------------------------------------------------
  // With P the symbol period, every time is one product of P and a small
  // factor, so no sum of products is needed later:
  // t_open - t_sf = (S - A - 20) P, t_end - t_sf = (S + N) P are formed as
  // S P - (A + 20) P and S P + N P in two halves, need = (2 A + 42 + N) P and
  // lowered = (N + 4 - L) P.
  carrier_t c2;
  logic bank2;
  stored_entry_t entry2;
  uw_len_t uw_len2;
  logic error2;
  logic [LEN_M1_W:0] length2;
  logic [PERIOD_W-1:0] period2;
  logic signed [NCO_W-1:0] nco2;

  logic error3_r;
  logic [PERIOD_W-1:0] period3_r;
  logic signed [NCO_W-1:0] nco3_r;
  logic [START_W-1:0] start3_r;
  logic [5:0] advance3_r;
  logic [LEN_M1_W:0] length3_r;
  logic [LEN_M1_W+1:0] need_factor3_r;
  logic signed [LEN_M1_W+2:0] low_factor3_r;
  chain_cfg_t chain3_r;

  assign c2 = stage_carrier_r[2];
  assign bank2 = ptr_r[plan_slot(c2)].bank;
  assign entry2 = i_rd_data[bank2];
  assign uw_len2 = i_uw_table[entry2.uw_index].length;
  assign length2 = {1'b0, entry2.length_m1} + 1'b1;
  assign period2 = i_cfg_data[CFG_PERIOD_LSB+:PERIOD_W];
  assign nco2 = i_cfg_data[CFG_NCO_LSB+:NCO_W];
  assign error2 = entry2.carrier != c2 || entry2.modulation == MOD_RSVD ||
      uw_len2 == UW_LEN_RSVD || entry2.aperture > APERTURE_W'(APERTURE_MAX);

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      error3_r <= error2;
      period3_r <= period2;
      nco3_r <= nco2;
      start3_r <= entry2.start;
      advance3_r <= 6'(entry2.aperture) + 6'(FILL_SYMBOLS);
      length3_r <= length2;
      need_factor3_r <= (LEN_M1_W + 2)'(entry2.aperture) * 2 + (LEN_M1_W + 2)'(2 * FILL_SYMBOLS + 2) +
          (LEN_M1_W + 2)'(length2);
      low_factor3_r <= $signed(
          (LEN_M1_W + 3)'(length2)
      ) + $signed(
          (LEN_M1_W + 3)'(4)
      ) - $signed(
          (LEN_M1_W + 3)'(uw_symbols(uw_len2))
      );
    end
  end

  // settings of the carrier's last opened burst, stable while its entry is
  // in the pipeline
  always_ff @(posedge i_clk) begin
    chain_cfg_t chain;
    chain = '0;
    for (int c = 0; c < PLAN_CARRIERS; c++) begin
      chain = chain | (stage_hot_r[2][c] ? i_chain[c] : '0);
    end
    if (valid_r[2]) begin
      chain3_r <= chain;
    end
  end

  // ---------------------------------------------------------------------------
  // PRODUCTS
  // ---------------------------------------------------------------------------
  logic [SYM_INC_W-1:0] inc3;
  rolloff_t rolloff3;
  logic [3:0] tim_kp3;
  logic [3:0] tim_ki3;
  chain_cfg_t chain_now3;

  logic error4_r;
  logic differ4_r;
  logic [PROD_S_W-1:0] prod_s4_r;
  logic [PROD_A_W-1:0] prod_a4_r;
  logic [PROD_L_W-1:0] prod_l4_r;
  logic [NEED_FX_W-1:0] prod_need4_r;
  logic signed [LOW_FX_W-1:0] prod_low4_r;

  assign inc3 = i_cfg_data[CFG_INC_LSB+:SYM_INC_W];
  assign rolloff3 = rolloff_t'(i_cfg_data[CFG_MODE_LSB+:2]);
  assign tim_kp3 = i_cfg_data[CFG_GAINS_LSB+:4];
  assign tim_ki3 = i_cfg_data[CFG_GAINS_LSB+4+:4];
  assign chain_now3 = '{
          nco_freq: nco3_r,
          sym_period: period3_r,
          sym_inc: inc3,
          rolloff: rolloff3,
          tim_kp_shift: tim_kp3,
          tim_ki_shift: tim_ki3
      };

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      error4_r <= error3_r;
      differ4_r <= chain_now3 != chain3_r;
      prod_s4_r <= PROD_S_W'(start3_r) * PROD_S_W'(period3_r);
      prod_a4_r <= PROD_A_W'(advance3_r) * PROD_A_W'(period3_r);
      prod_l4_r <= PROD_L_W'(length3_r) * PROD_L_W'(period3_r);
      prod_need4_r <= NEED_FX_W'(need_factor3_r) * NEED_FX_W'(period3_r);
      prod_low4_r <= LOW_FX_W'(low_factor3_r) * $signed(LOW_FX_W'(period3_r));
    end
  end

  // ---------------------------------------------------------------------------
  // SUMS, LOW HALVES
  // ---------------------------------------------------------------------------
  function automatic logic [NEED_W-1:0] clocks_of(input logic signed [LOW_FX_W-FRAC_W-1:0] whole);
    if (whole < 0) begin
      return '0;
    end
    if (whole > $signed((LOW_FX_W - FRAC_W)'({NEED_W{1'b1}}))) begin
      return '1;
    end
    return NEED_W'(whole);
  endfunction

  logic error5_r;
  logic differ5_r;
  logic [HALF_W:0] open_low5_r;  // with the borrow on top
  logic [HALF_W:0] end_low5_r;  // with the carry on top
  logic [PROD_S_W-1:HALF_W] s_high5_r;
  logic [HALF_W-1:FRAC_W] s_low5_r;
  logic [PROD_S_W-1:HALF_W] a_high5_r;
  logic [PROD_S_W-1:HALF_W] l_high5_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      error5_r <= error4_r;
      differ5_r <= differ4_r;
      open_low5_r <= {1'b0, prod_s4_r[HALF_W-1:0]} - {1'b0, prod_a4_r[HALF_W-1:0]};
      end_low5_r <= {1'b0, prod_s4_r[HALF_W-1:0]} + {1'b0, prod_l4_r[HALF_W-1:0]};
      s_high5_r <= prod_s4_r[PROD_S_W-1:HALF_W];
      s_low5_r <= prod_s4_r[HALF_W-1:FRAC_W];
      a_high5_r <= (PROD_S_W - HALF_W)'(prod_a4_r >> HALF_W);
      l_high5_r <= (PROD_S_W - HALF_W)'(prod_l4_r >> HALF_W);
    end
  end

  // ---------------------------------------------------------------------------
  // SUMS, HIGH HALVES
  // ---------------------------------------------------------------------------
  logic signed [PROD_S_W-HALF_W+1:0] open_high5;
  logic [PROD_S_W-HALF_W+1:0] end_high5;

  logic error6_r;
  logic differ6_r;
  logic signed [WHOLE_W-1:0] open6_r;  // clocks from t_sf, floored
  logic [WHOLE_W-1:0] start6_r;
  logic [WHOLE_W-1:0] end6_r;

  assign open_high5 = $signed(
      {2'b00, s_high5_r}
  ) - $signed(
      {2'b00, a_high5_r}
  ) - $signed(
      (PROD_S_W - HALF_W + 2)'(open_low5_r[HALF_W])
  );
  assign end_high5 = {2'b00, s_high5_r} + {2'b00, l_high5_r} + (PROD_S_W - HALF_W + 2)'(end_low5_r[HALF_W]);

  always_ff @(posedge i_clk) begin
    if (valid_r[5]) begin
      error6_r <= error5_r;
      differ6_r <= differ5_r;
      open6_r <= WHOLE_W'({open_high5, open_low5_r[HALF_W-1:FRAC_W]});
      start6_r <= WHOLE_W'({s_high5_r, s_low5_r});
      end6_r <= WHOLE_W'({end_high5, end_low5_r[HALF_W-1:FRAC_W]});
    end
  end

  // ---------------------------------------------------------------------------
  // ABSOLUTE TIMES
  // ---------------------------------------------------------------------------
  // t_sf plus the whole clocks, as two 24-bit halves with a registered carry.
  time_t sf_start6;
  logic [TIME_HALF_W:0] open_low6;
  logic [TIME_HALF_W:0] start_low6;
  logic [TIME_HALF_W:0] end_low6;

  logic error7_r;
  logic differ7_r;
  logic [TIME_HALF_W:0] open_low7_r;
  logic [TIME_HALF_W:0] start_low7_r;
  logic [TIME_HALF_W:0] end_low7_r;
  logic [TIME_HALF_W-1:0] sf_high7_r;
  logic [TIME_HALF_W-1:0] open_high7_r;
  logic [TIME_HALF_W-1:0] start_high7_r;
  logic [TIME_HALF_W-1:0] end_high7_r;

  assign sf_start6  = i_sf_table[stage_tag_r[6]].start;
  assign open_low6  = {1'b0, sf_start6[TIME_HALF_W-1:0]} + {1'b0, open6_r[TIME_HALF_W-1:0]};
  assign start_low6 = {1'b0, sf_start6[TIME_HALF_W-1:0]} + {1'b0, start6_r[TIME_HALF_W-1:0]};
  assign end_low6   = {1'b0, sf_start6[TIME_HALF_W-1:0]} + {1'b0, end6_r[TIME_HALF_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      error7_r <= error6_r;
      differ7_r <= differ6_r;
      open_low7_r <= open_low6;
      start_low7_r <= start_low6;
      end_low7_r <= end_low6;
      sf_high7_r <= sf_start6[TIME_W-1:TIME_HALF_W];
      open_high7_r <= TIME_HALF_W'(open6_r >>> TIME_HALF_W);
      start_high7_r <= TIME_HALF_W'(start6_r >> TIME_HALF_W);
      end_high7_r <= TIME_HALF_W'(end6_r >> TIME_HALF_W);
    end
  end

  time_t t_open7;
  time_t t_start7;
  time_t t_end7;

  assign t_open7 = {
    sf_high7_r + open_high7_r + TIME_HALF_W'(open_low7_r[TIME_HALF_W]), open_low7_r[TIME_HALF_W-1:0]
  };
  assign t_start7 = {
    sf_high7_r + start_high7_r + TIME_HALF_W'(start_low7_r[TIME_HALF_W]),
    start_low7_r[TIME_HALF_W-1:0]
  };
  assign t_end7 = {
    sf_high7_r + end_high7_r + TIME_HALF_W'(end_low7_r[TIME_HALF_W]), end_low7_r[TIME_HALF_W-1:0]
  };

  logic  error8_r;
  logic  differ8_r;
  time_t t_start8_r;
  time_t last_end8_r;
  logic  last_valid8_r;

  // The previous burst of the carrier cannot change while its next entry is
  // in the pipeline, so its end is taken late, next to its use.
  always_ff @(posedge i_clk) begin
    time_t last_end;
    logic  last_valid;
    last_end   = '0;
    last_valid = 1'b0;
    for (int c = 0; c < PLAN_CARRIERS; c++) begin
      last_end   = last_end | (stage_hot_r[7][c] ? i_last_end[c] : '0);
      last_valid = last_valid | (stage_hot_r[7][c] && i_last_valid[c]);
    end
    if (valid_r[7]) begin
      error8_r <= error7_r;
      differ8_r <= differ7_r;
      t_start8_r <= t_start7;
      last_end8_r <= last_end;
      last_valid8_r <= last_valid;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT CHECK
  // ---------------------------------------------------------------------------
  carrier_t c8;
  logic [SF_TAG_W-1:0] next_tag8;
  logic beyond8;
  logic overlap8;

  assign c8 = stage_carrier_r[8];
  assign next_tag8 = stage_tag_r[8] + 1'b1;
  assign beyond8 = i_sf_table[next_tag8].known && !time_before(
      t_start8_r, i_sf_table[next_tag8].start
  );
  assign overlap8 = last_valid8_r && time_before(t_start8_r, last_end8_r);

  // ---------------------------------------------------------------------------
  // SCAN FOR ENTRIES BEYOND THEIR SUPERFRAME
  // ---------------------------------------------------------------------------
  // The start of the following superframe is unknown at prefetch in external
  // mode, so every waiting slot is compared again once per PLAN_CARRIERS clocks.
  logic [PLAN_CARRIERS-1:0] scan_hot_r;
  plan_slot_t scan_r;
  logic scan_slot;
  time_t scan_start;
  logic [SF_TAG_W-1:0] scan_tag;
  logic [COUNT_W-1:0] scan_left;
  logic scan_beyond;

  always_comb begin
    scan_slot  = 1'b0;
    scan_start = '0;
    scan_tag   = '0;
    scan_left  = '0;
    for (int c = 0; c < PLAN_CARRIERS; c++) begin
      if (scan_hot_r[c]) begin
        scan_slot = state_r[c] == PTR_SLOT;
        scan_tag  = ptr_r[c].superframe[SF_TAG_W-1:0] + 1'b1;
        scan_left = ptr_r[c].left;
      end
      scan_start = scan_start | (scan_hot_r[c] ? start_r[c] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // DUE SELECTION
  // ---------------------------------------------------------------------------
  // A slot due in clock t is picked in t - 2 and its contents are registered
  // in t - 1, so the wide selection is driven from one-hot registers.
  logic [PLAN_CARRIERS-1:0] due_bits;
  logic [PLAN_CARRIERS-1:0] due_hot;
  logic due;
  logic sel_valid_r;
  logic [PLAN_CARRIERS-1:0] sel_slot_r;  // copies for the slot, pointer and carrier
  logic [PLAN_CARRIERS-1:0] sel_ptr_r;
  cand_t cand_r;

  always_comb begin
    due_hot = '0;
    for (int c = PLAN_CARRIERS - 1; c >= 0; c--) begin
      due_bits[c] = state_r[c] == PTR_SLOT && !time_before(i_time_ahead, open_r[c]);
      if (due_bits[c]) begin
        due_hot = PLAN_CARRIERS'(1) << c;
      end
    end
  end

  assign due = |due_bits && i_run;
  assign scan_beyond = scan_slot && !(due && |(due_hot & scan_hot_r)) &&
      i_sf_table[scan_tag].known && !time_before(
      scan_start, i_sf_table[scan_tag].start
  );

  // lateness in the clock the candidate is presented
  // A pile of due entries can hold a slot back by hundreds of clocks, so the
  // whole difference is taken. From 63 clocks on, late saturates and
  // sd_btp_issue drops the entry, because the lane cannot place its mark.
  time_t open_sel;
  time_t late_full;
  logic [OPEN_LATE_W-1:0] late_sel;

  always_comb begin
    open_sel = '0;
    for (int c = 0; c < PLAN_CARRIERS; c++) begin
      open_sel = open_sel | (sel_slot_r[c] ? open_r[c] : '0);
    end
  end

  assign late_full = i_time_ahead + ~open_sel;  // time base + 1 - t_open in one adder
  assign late_sel  = (|late_full[TIME_W-1:OPEN_LATE_W]) ? '1 : late_full[OPEN_LATE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_slot_r <= '0;
      sel_ptr_r <= '0;
      cand_r.valid <= 1'b0;
    end else begin
      sel_valid_r <= due;
      sel_slot_r <= due ? due_hot : '0;
      sel_ptr_r <= due ? due_hot : '0;
      cand_r.valid <= sel_valid_r && i_run;
    end
    if (sel_valid_r) begin
      carrier_t carrier;
      ptr_t ptr;
      slot_t slot;
      carrier = '0;
      ptr = '0;
      slot = '0;
      for (int c = 0; c < PLAN_CARRIERS; c++) begin
        if (sel_ptr_r[c]) begin
          carrier = plan_carrier(c);
        end
        ptr  = ptr | (sel_ptr_r[c] ? ptr_r[c] : '0);
        slot = slot | (sel_slot_r[c] ? slot_r[c] : '0);
      end
      cand_r.carrier <= carrier;
      cand_r.ptr <= ptr;
      cand_r.slot <= slot;
      cand_r.late <= late_sel;
    end
  end

  assign o_cand = cand_r;

  // ---------------------------------------------------------------------------
  // STATE UPDATE
  // ---------------------------------------------------------------------------
  logic [COUNT_W:0] errors8;
  logic [COUNT_W:0] errors_scan;

  assign errors8 = (valid_r[8] && (error8_r || beyond8)) ?
      (beyond8 ? {1'b0, stage_left_r[8]} + 1'b1 : (COUNT_W + 1)'(1)) : '0;
  assign errors_scan = scan_beyond ? {1'b0, scan_left} + 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      scan_r <= '0;
      scan_hot_r <= PLAN_CARRIERS'(1);
      for (int c = 0; c < PLAN_CARRIERS; c++) begin
        state_r[c] <= PTR_WAIT;
        ptr_r[c] <= '0;
        ptr_r[c].superframe <= '1;
      end
    end else if (!i_run) begin
      valid_r <= '0;
      for (int c = 0; c < PLAN_CARRIERS; c++) begin
        state_r[c] <= PTR_WAIT;
        ptr_r[c].superframe <= '1;
        ptr_r[c].left <= '0;
      end
    end else begin
      valid_r <= {valid_r[STAGES-1:1], job && job_state_nxt == PTR_BUSY};
      scan_r <= scan_r + 1'b1;
      scan_hot_r <= {scan_hot_r[PLAN_CARRIERS-2:0], scan_hot_r[PLAN_CARRIERS-1]};

      // released by a decision
      if (i_decide) begin
        for (int c = 0; c < PLAN_CARRIERS; c++) begin
          if (state_r[c] == PTR_WAIT) begin
            state_r[c] <= PTR_ADV;
          end
        end
      end

      if (job) begin
        state_r[plan_slot(job_carrier)] <= job_state_nxt;
        ptr_r[plan_slot(job_carrier)]   <= job_ptr_nxt;
      end

      if (valid_r[8]) begin
        if (error8_r || beyond8) begin
          state_r[plan_slot(c8)] <= PTR_ADV;
          if (beyond8) begin
            ptr_r[plan_slot(c8)].left <= '0;
          end
        end else begin
          state_r[plan_slot(c8)] <= PTR_SLOT;
        end
      end

      if (scan_beyond) begin
        state_r[scan_r] <= PTR_ADV;
        ptr_r[scan_r].left <= '0;
      end

      if (due) begin
        for (int c = 0; c < PLAN_CARRIERS; c++) begin
          if (due_hot[c]) begin
            state_r[c] <= PTR_ADV;
          end
        end
      end
    end
  end

  // Slots hold the entry from decode onwards, so they double as the
  // pipeline's registers for that carrier.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < PLAN_CARRIERS; c++) begin
      if (valid_r[2] && stage_hot_r[2][c]) begin
        slot_r[c].modulation <= entry2.modulation;
        slot_r[c].length_m1 <= entry2.length_m1;
        slot_r[c].uw_index <= entry2.uw_index;
        slot_r[c].uw_length <= uw_len2;
        slot_r[c].aperture <= entry2.aperture;
        slot_r[c].cfg.enable <= 1'b1;
        slot_r[c].cfg.nco_freq <= nco2;
        slot_r[c].cfg.sym_period <= period2;
        slot_r[c].payload_bad <= length2 < (LEN_M1_W + 1)'(uw_symbols(
            uw_len2
        )) + (LEN_M1_W + 1)'(PAYLOAD_MIN);
      end
      if (valid_r[3] && stage_hot_r[3][c]) begin
        slot_r[c].cfg.sym_inc <= inc3;
        slot_r[c].cfg.rolloff <= rolloff3;
        slot_r[c].cfg.tim_kp_shift <= tim_kp3;
        slot_r[c].cfg.tim_ki_shift <= tim_ki3;
        slot_r[c].cfg.car_kp_shift <= i_cfg_data[CFG_GAINS_LSB+8+:4];
        slot_r[c].cfg.car_ki_shift <= i_cfg_data[CFG_GAINS_LSB+12+:4];
        slot_r[c].cfg.win_tan <= i_cfg_data[CFG_TAN_LSB+:WIN_TAN_W];
        slot_r[c].cfg.win_track <= i_cfg_data[CFG_MODE_LSB+2];
        slot_r[c].cfg.llr6 <= i_cfg_data[CFG_MODE_LSB+3];
      end
      if (valid_r[4] && stage_hot_r[4][c]) begin
        slot_r[c].need <= clocks_of((LOW_FX_W - FRAC_W)'(prod_need4_r >> FRAC_W));
        slot_r[c].lowered <= clocks_of((LOW_FX_W - FRAC_W)'(prod_low4_r >>> FRAC_W));
      end
      if (valid_r[7] && stage_hot_r[7][c]) begin
        open_r[c] <= t_open7;
        start_r[c] <= t_start7;
        slot_r[c].t_end <= t_end7;
      end
      if (valid_r[8] && stage_hot_r[8][c]) begin
        slot_r[c].overlap <= overlap8;
        slot_r[c].differ  <= differ8_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 1; s <= STAGES; s++) begin
      if (s == 1) begin
        if (job) begin
          stage_carrier_r[1] <= job_carrier;
          stage_hot_r[1] <= PLAN_CARRIERS'(1) << plan_slot(job_carrier);
          stage_tag_r[1] <= job_ptr_nxt.superframe[SF_TAG_W-1:0];
          stage_left_r[1] <= job_ptr_nxt.left;
        end
      end else if (valid_r[s-1]) begin
        stage_carrier_r[s] <= stage_carrier_r[s-1];
        stage_hot_r[s] <= stage_hot_r[s-1];
        stage_tag_r[s] <= stage_tag_r[s-1];
        stage_left_r[s] <= stage_left_r[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PLAN ERRORS
  // ---------------------------------------------------------------------------
  // New errors are registered before they are added, so a count shows one
  // clock later.
  logic [ERR_W-1:0] errors_r;
  logic [ERR_W+1:0] errors_sum;
  logic [COUNT_W:0] errors8_r;
  logic [COUNT_W:0] errors_scan_r;
  logic [COUNT_W-1:0] errors_job_r;
  logic errors_strobe_r;

  assign errors_sum = (ERR_W + 2)'(errors_r) + (ERR_W + 2)'(errors8_r) +
      (ERR_W + 2)'(errors_scan_r) + (ERR_W + 2)'(errors_job_r) + (ERR_W + 2)'(errors_strobe_r) -
      (ERR_W + 2)'(errors_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      errors_r <= '0;
      errors8_r <= '0;
      errors_scan_r <= '0;
      errors_job_r <= '0;
      errors_strobe_r <= 1'b0;
    end else begin
      errors_r <= (errors_sum > (ERR_W + 2)'({ERR_W{1'b1}})) ? '1 : ERR_W'(errors_sum);
      errors8_r <= errors8;
      errors_scan_r <= errors_scan;
      errors_job_r <= job ? job_errors : '0;
      errors_strobe_r <= i_strobe_error;
    end
  end

  assign o_plan_error = errors_r != '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // stage 8 only completes carriers that are in the pipeline
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      valid_r[8] |-> state_r[plan_slot(
      c8
  )] == PTR_BUSY);

  // a carrier has one entry in the pipeline at most
  for (genvar c = 0; c < PLAN_CARRIERS; c++) begin : g_one
    logic [STAGES:1] in_stage;
    always_comb begin
      for (int s = 1; s <= STAGES; s++) begin
        in_stage[s] = valid_r[s] && stage_carrier_r[s] == plan_carrier(c);
      end
    end
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(in_stage));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) |in_stage |-> state_r[c] == PTR_BUSY);
  end

  // the one-hot copies follow the carrier number
  for (genvar s = 1; s <= STAGES; s++) begin : g_hot
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[s] |-> stage_hot_r[s] == PLAN_CARRIERS'(1) << plan_slot(
        stage_carrier_r[s]
    ));
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_hot_r == PLAN_CARRIERS'(1) << scan_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      sel_slot_r
  ) && sel_slot_r == sel_ptr_r && (sel_valid_r == |sel_slot_r));

  // a selected entry leaves its slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_r.valid |-> !i_run || state_r[plan_slot(
      cand_r.carrier
  )] != PTR_SLOT);

  // the engine and the scan never resolve the same carrier in one clock
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[8] && scan_beyond |-> plan_slot(
      c8
  ) != scan_r);

  // a picked job still holds the pointer of its carrier
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job |-> job_ptr == ptr_r[plan_slot(
      job_carrier
  )]);

  // the presented candidate is due
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_valid_r |-> !time_before(
      i_time_ahead - TIME_W'(1), open_sel
  ));
`endif

endmodule
