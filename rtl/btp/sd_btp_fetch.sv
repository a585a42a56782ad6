// Per-carrier plan pointers, entry prefetch with time conversion, and due selection.
module sd_btp_fetch
  import sd_pkg::*;
  import sd_btp_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_run,
    input  time_t                                              i_time_next,
    input  logic                                               i_decide,
    input  logic          [        SF_W-1:0]                   i_dec_sf,
    input  sf_info_t      [     SF_TAGS-1:0]                   i_sf_table,
    input  logic                                               i_strobe_error,
    // banks
    input  segment_t      [             1:0][NUM_CARRIERS-1:0] i_seg,
    input  carrier_cfg_t  [             1:0][NUM_CARRIERS-1:0] i_cfg,
    input  logic                                               i_port_busy,
    output logic                                               o_rd_en,
    output logic                                               o_rd_bank,
    output logic          [     ENTRY_W-1:0]                   o_rd_entry,
    input  stored_entry_t [             1:0]                   i_rd_data,
    input  uw_entry_t     [  UW_ENTRIES-1:0]                   i_uw_table,
    // previous burst of each carrier
    input  time_t         [NUM_CARRIERS-1:0]                   i_last_end,
    input  chain_cfg_t    [NUM_CARRIERS-1:0]                   i_chain,
    // due entry
    output cand_t                                              o_cand,
    output logic                                               o_plan_error
);

  localparam int unsigned STAGES = 5;  // read request to slot check
  localparam int unsigned DIFF_W = PROD_S_W + 1;
  localparam int unsigned NEED_FX_W = PROD_L_W + 2;

  // ---------------------------------------------------------------------------
  // POINTERS AND SLOTS
  // ---------------------------------------------------------------------------
  ptr_state_t [NUM_CARRIERS-1:0] state_r;
  ptr_t [NUM_CARRIERS-1:0] ptr_r;
  slot_t [NUM_CARRIERS-1:0] slot_r;

  logic [STAGES:1] valid_r;
  carrier_t [STAGES:1] stage_carrier_r;

  // ---------------------------------------------------------------------------
  // JOB SELECTION
  // ---------------------------------------------------------------------------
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

  logic [NUM_CARRIERS-1:0] adv_bits;

  always_comb begin
    job_carrier = '0;
    adv_bits = '0;
    for (int c = NUM_CARRIERS - 1; c >= 0; c--) begin
      adv_bits[c] = state_r[c] == PTR_ADV;
      if (adv_bits[c]) begin
        job_carrier = carrier_t'(c);
      end
    end
  end

  assign job = |adv_bits && i_run && !i_port_busy;

  always_comb begin
    job_ptr = ptr_r[job_carrier];
    enter_sf = job_ptr.superframe + 1'b1;
    enter_bank = i_sf_table[enter_sf[SF_TAG_W-1:0]].bank;
    enter_seg = i_seg[enter_bank][job_carrier];
    enter_enable = i_cfg[enter_bank][job_carrier].enable;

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

  // ---------------------------------------------------------------------------
  // DECODE AND PRODUCTS
  // ---------------------------------------------------------------------------
  carrier_t c2;
  logic bank2;
  stored_entry_t entry2;
  carrier_cfg_t cfg2;
  uw_len_t uw_len2;
  logic error2;
  logic [START_W-1:0] start2;
  logic [5:0] advance2;
  logic [LEN_M1_W:0] length2;

  logic error3_r;
  logic [PROD_S_W-1:0] prod_s3_r;
  logic [PROD_A_W-1:0] prod_a3_r;
  logic [PROD_L_W-1:0] prod_l3_r;

  assign c2 = stage_carrier_r[2];
  assign bank2 = ptr_r[c2].bank;
  assign entry2 = i_rd_data[bank2];
  assign cfg2 = i_cfg[bank2][c2];
  assign uw_len2 = i_uw_table[entry2.uw_index].length;
  assign start2 = entry2.start;
  assign advance2 = 6'(entry2.aperture) + 6'(FILL_SYMBOLS);
  assign length2 = {1'b0, entry2.length_m1} + 1'b1;
  assign error2 = entry2.carrier != c2 || entry2.modulation == MOD_RSVD ||
      uw_len2 == UW_LEN_RSVD || entry2.aperture > APERTURE_W'(APERTURE_MAX);

  always_ff @(posedge i_clk) begin
    if (valid_r[2]) begin
      error3_r  <= error2;
      prod_s3_r <= PROD_S_W'(start2) * PROD_S_W'(cfg2.sym_period);
      prod_a3_r <= PROD_A_W'(advance2) * PROD_A_W'(cfg2.sym_period);
      prod_l3_r <= PROD_L_W'(length2) * PROD_L_W'(cfg2.sym_period);
    end
  end

  // ---------------------------------------------------------------------------
  // SUMS
  // ---------------------------------------------------------------------------
  carrier_t c3;
  logic [PERIOD_W-1:0] period3;
  logic [PERIOD_W+6:0] uw_prod3;

  logic error4_r;
  logic [PROD_S_W-1:0] prod_s4_r;
  logic signed [DIFF_W-1:0] diff4_r;
  logic [PROD_S_W:0] end4_r;
  logic [NEED_FX_W-FRAC_W-1:0] need4_r;
  logic signed [NEED_FX_W-FRAC_W:0] lowered4_r;

  assign c3 = stage_carrier_r[3];
  assign period3 = slot_r[c3].cfg.sym_period;

  always_comb begin
    case (slot_r[c3].uw_length)
      UW_LEN_32: uw_prod3 = (PERIOD_W + 7)'(period3) << 5;
      UW_LEN_48: uw_prod3 = ((PERIOD_W + 7)'(period3) << 5) + ((PERIOD_W + 7)'(period3) << 4);
      default:   uw_prod3 = (PERIOD_W + 7)'(period3) << 6;
    endcase
  end

  logic [NEED_FX_W-1:0] twice_a3;
  logic [NEED_FX_W-1:0] twice_p3;
  logic signed [NEED_FX_W:0] length3;
  logic signed [NEED_FX_W:0] margin3;
  logic signed [NEED_FX_W:0] uw3;

  assign twice_a3 = NEED_FX_W'(prod_a3_r) << 1;
  assign twice_p3 = NEED_FX_W'(period3) << 1;
  assign length3 = $signed((NEED_FX_W + 1)'(prod_l3_r));
  assign margin3 = $signed((NEED_FX_W + 1)'(period3) << 2);
  assign uw3 = $signed((NEED_FX_W + 1)'(uw_prod3));

  always_ff @(posedge i_clk) begin
    if (valid_r[3]) begin
      error4_r <= error3_r;
      prod_s4_r <= prod_s3_r;
      diff4_r <= $signed(DIFF_W'(prod_s3_r)) - $signed(DIFF_W'(prod_a3_r));
      end4_r <= {1'b0, prod_s3_r} + (PROD_S_W + 1)'(prod_l3_r);
      need4_r <= (NEED_FX_W - FRAC_W)'((twice_a3 + NEED_FX_W'(prod_l3_r) + twice_p3) >> FRAC_W);
      lowered4_r <= (NEED_FX_W - FRAC_W + 1)'((length3 + margin3 - uw3) >>> FRAC_W);
    end
  end

  // ---------------------------------------------------------------------------
  // ABSOLUTE TIMES
  // ---------------------------------------------------------------------------
  carrier_t c4;
  time_t sf_start4;
  logic error5_r;

  assign c4 = stage_carrier_r[4];
  assign sf_start4 = i_sf_table[ptr_r[c4].superframe[SF_TAG_W-1:0]].start;

  function automatic logic [NEED_W-1:0] clocks_of(input logic signed [NEED_FX_W-FRAC_W:0] whole);
    if (whole < 0) begin
      return '0;
    end
    if (whole > $signed((NEED_FX_W - FRAC_W + 1)'({NEED_W{1'b1}}))) begin
      return '1;
    end
    return NEED_W'(whole);
  endfunction

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      error5_r <= error4_r;
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT CHECK
  // ---------------------------------------------------------------------------
  carrier_t c5;
  logic next_known5;
  time_t next_start5;
  logic [SF_TAG_W-1:0] next_tag5;
  logic beyond5;
  logic overlap5;
  logic differ5;
  chain_cfg_t chain5;

  assign chain5 = '{
          nco_freq: slot_r[c5].cfg.nco_freq,
          sym_period: slot_r[c5].cfg.sym_period,
          sym_inc: slot_r[c5].cfg.sym_inc,
          rolloff: slot_r[c5].cfg.rolloff,
          tim_kp_shift: slot_r[c5].cfg.tim_kp_shift,
          tim_ki_shift: slot_r[c5].cfg.tim_ki_shift
      };

  assign c5 = stage_carrier_r[5];
  assign next_tag5 = ptr_r[c5].superframe[SF_TAG_W-1:0] + 1'b1;
  assign next_known5 = i_sf_table[next_tag5].known;
  assign next_start5 = i_sf_table[next_tag5].start;
  assign beyond5 = next_known5 && slot_r[c5].t_start >= next_start5;
  assign overlap5 = slot_r[c5].t_start < i_last_end[c5];
  assign differ5 = chain5 != i_chain[c5];

  // ---------------------------------------------------------------------------
  // SCAN FOR ENTRIES BEYOND THEIR SUPERFRAME
  // ---------------------------------------------------------------------------
  // The start of the following superframe is unknown at prefetch in external
  // mode, so every waiting slot is compared again once per 16 clocks.
  carrier_t scan_r;
  logic [SF_TAG_W-1:0] scan_tag;
  logic scan_beyond;

  assign scan_tag = ptr_r[scan_r].superframe[SF_TAG_W-1:0] + 1'b1;

  // ---------------------------------------------------------------------------
  // DUE SELECTION
  // ---------------------------------------------------------------------------
  logic due;
  carrier_t due_carrier;
  cand_t cand_r;

  logic [NUM_CARRIERS-1:0] due_bits;

  always_comb begin
    due_carrier = '0;
    due_bits = '0;
    for (int c = NUM_CARRIERS - 1; c >= 0; c--) begin
      due_bits[c] = state_r[c] == PTR_SLOT && i_time_next >= slot_r[c].t_open;
      if (due_bits[c]) begin
        due_carrier = carrier_t'(c);
      end
    end
  end

  assign due = |due_bits && i_run;

  assign scan_beyond = state_r[scan_r] == PTR_SLOT && !(due && due_carrier == scan_r) &&
      i_sf_table[scan_tag].known && slot_r[scan_r].t_start >= i_sf_table[scan_tag].start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_r.valid <= 1'b0;
    end else begin
      cand_r.valid <= due;
    end
    if (due) begin
      cand_r.carrier <= due_carrier;
      cand_r.ptr <= ptr_r[due_carrier];
      cand_r.slot <= slot_r[due_carrier];
    end
  end

  assign o_cand = cand_r;

  // ---------------------------------------------------------------------------
  // STATE UPDATE
  // ---------------------------------------------------------------------------
  logic [COUNT_W:0] errors5;
  logic [COUNT_W:0] errors_scan;

  assign errors5 = (valid_r[5] && (error5_r || beyond5)) ?
      (beyond5 ? {1'b0, ptr_r[c5].left} + 1'b1 : (COUNT_W + 1)'(1)) : '0;
  assign errors_scan = scan_beyond ? {1'b0, ptr_r[scan_r].left} + 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      scan_r  <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        state_r[c] <= PTR_WAIT;
        ptr_r[c] <= '0;
        ptr_r[c].superframe <= '1;
      end
    end else if (!i_run) begin
      valid_r <= '0;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        state_r[c] <= PTR_WAIT;
        ptr_r[c].superframe <= '1;
        ptr_r[c].left <= '0;
      end
    end else begin
      valid_r <= {valid_r[STAGES-1:1], job && job_state_nxt == PTR_BUSY};
      scan_r  <= scan_r + 1'b1;

      // released by a decision
      if (i_decide) begin
        for (int c = 0; c < NUM_CARRIERS; c++) begin
          if (state_r[c] == PTR_WAIT) begin
            state_r[c] <= PTR_ADV;
          end
        end
      end

      if (job) begin
        state_r[job_carrier] <= job_state_nxt;
        ptr_r[job_carrier]   <= job_ptr_nxt;
      end

      if (valid_r[5]) begin
        if (error5_r || beyond5) begin
          state_r[c5] <= PTR_ADV;
          if (beyond5) begin
            ptr_r[c5].left <= '0;
          end
        end else begin
          state_r[c5] <= PTR_SLOT;
        end
      end

      if (scan_beyond) begin
        state_r[scan_r] <= PTR_ADV;
        ptr_r[scan_r].left <= '0;
      end

      if (due) begin
        state_r[due_carrier] <= PTR_ADV;
      end
    end
  end

  // Slots hold the entry from decode onwards, so they double as the
  // pipeline's registers for that carrier.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (valid_r[2] && c2 == carrier_t'(c)) begin
        slot_r[c].modulation <= entry2.modulation;
        slot_r[c].length_m1 <= entry2.length_m1;
        slot_r[c].uw_index <= entry2.uw_index;
        slot_r[c].uw_length <= uw_len2;
        slot_r[c].aperture <= entry2.aperture;
        slot_r[c].cfg <= cfg2;
        slot_r[c].payload_bad <= length2 < (LEN_M1_W + 1)'(uw_symbols(
            uw_len2
        )) + (LEN_M1_W + 1)'(PAYLOAD_MIN);
      end
      if (valid_r[4] && c4 == carrier_t'(c)) begin
        slot_r[c].t_open <= sf_start4 + TIME_W'(diff4_r >>> FRAC_W);
        slot_r[c].t_start <= sf_start4 + TIME_W'(prod_s4_r >> FRAC_W);
        slot_r[c].t_end <= sf_start4 + TIME_W'(end4_r >> FRAC_W);
        slot_r[c].need <= clocks_of($signed({1'b0, need4_r}));
        slot_r[c].lowered <= clocks_of(lowered4_r);
      end
      if (valid_r[5] && c5 == carrier_t'(c)) begin
        slot_r[c].overlap <= overlap5;
        slot_r[c].differ  <= differ5;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 1; s <= STAGES; s++) begin
      if (s == 1) begin
        if (job) begin
          stage_carrier_r[1] <= job_carrier;
        end
      end else if (valid_r[s-1]) begin
        stage_carrier_r[s] <= stage_carrier_r[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PLAN ERRORS
  // ---------------------------------------------------------------------------
  logic [ERR_W-1:0] errors_r;
  logic [ERR_W+1:0] errors_sum;

  assign errors_sum = (ERR_W + 2)'(errors_r) + (ERR_W + 2)'(errors5) + (ERR_W + 2)'(errors_scan) +
      (ERR_W + 2)'(job ? job_errors : '0) + (ERR_W + 2)'(i_strobe_error) -
      (ERR_W + 2)'(errors_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      errors_r <= '0;
    end else begin
      errors_r <= (errors_sum > (ERR_W + 2)'({ERR_W{1'b1}})) ? '1 : ERR_W'(errors_sum);
    end
  end

  assign o_plan_error = errors_r != '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // stage 5 only completes carriers that are in the pipeline
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      valid_r[5] |-> state_r[c5] == PTR_BUSY);

  // a carrier has one entry in the pipeline at most
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_one
    logic [STAGES:1] in_stage;
    always_comb begin
      for (int s = 1; s <= STAGES; s++) begin
        in_stage[s] = valid_r[s] && stage_carrier_r[s] == carrier_t'(c);
      end
    end
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(in_stage));
    assert property (@(posedge i_clk) disable iff (!i_rst_n) |in_stage |-> state_r[c] == PTR_BUSY);
  end

  // a selected entry leaves its slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cand_r.valid |-> !i_run || state_r[cand_r.carrier] != PTR_SLOT);

  // the engine and the scan never resolve the same carrier in one clock
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[5] && scan_beyond |-> c5 != scan_r);
`endif

endmodule
