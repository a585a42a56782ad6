// Matched filter, Farrow interpolator and Gardner timing loop for one lane.
module sd_mf
  import sd_pkg::*;
  import sd_mf_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  tune_item_t                      i_item,
    input  burst_desc_t                     i_desc,
    input  logic        [LANE_CHANNELS-1:0] i_active,
    input  tcorr_t                          i_tcorr,
    output mf_item_t                        o_item,
    output logic                            o_late_corr
);

  localparam int unsigned CENTRE = TAPS / 2;
  localparam int unsigned COUNT_W = $clog2(CENTRE + 1);

  // ---------------------------------------------------------------------------
  // INPUT
  // ---------------------------------------------------------------------------
  lane_ch_t in_ch;
  logic take;
  logic open_take;
  coef_sel_t open_sel;
  coef_sel_t carrier_sel;

  assign in_ch = i_item.carrier[LANE_CH_W-1:0];
  assign take = i_item.valid && i_active[in_ch];
  assign open_take = take && i_item.open;
  assign open_sel = coef_select(i_desc.cfg.rolloff, i_desc.cfg.sym_inc[SYM_INC_W-1:BIN_SHIFT]);

  // ---------------------------------------------------------------------------
  // CARRIER SETTINGS
  // ---------------------------------------------------------------------------
  // Only the filter and loop settings of the carrier's latest opening are kept,
  // the symbol period as the reciprocal of the increment. sd_det takes the
  // whole descriptor from sd_tune.
  typedef struct packed {
    recip_t recip;
    logic [SYM_INC_W-1:0] sym_inc;
    rolloff_t rolloff;
    shift_t kp_shift;
    shift_t ki_shift;
  } mf_cfg_t;

  mf_cfg_t cfg_r[LANE_CHANNELS];
  logic [LANE_CHANNELS-1:0][SYM_INC_W-1:0] sym_inc;
  recip_t [LANE_CHANNELS-1:0] recip;
  shift_t [LANE_CHANNELS-1:0] kp_shift;
  shift_t [LANE_CHANNELS-1:0] ki_shift;
  logic unused_desc_fields;  // read by sd_tune and sd_det

  assign unused_desc_fields = ^{
    i_desc.seq,
    i_desc.superframe,
    i_desc.entry,
    i_desc.bank,
    i_desc.modulation,
    i_desc.length_m1,
    i_desc.uw_index,
    i_desc.uw_length,
    i_desc.aperture,
    i_desc.cfg.enable,
    i_desc.cfg.nco_freq,
    i_desc.cfg.car_kp_shift,
    i_desc.cfg.car_ki_shift,
    i_desc.cfg.win_tan,
    i_desc.cfg.win_track,
    i_desc.cfg.llr6
  };

  always_ff @(posedge i_clk) begin
    if (open_take) begin
      cfg_r[in_ch].recip <= recip_of(i_desc.cfg.sym_period);
      cfg_r[in_ch].sym_inc <= i_desc.cfg.sym_inc;
      cfg_r[in_ch].rolloff <= i_desc.cfg.rolloff;
      cfg_r[in_ch].kp_shift <= i_desc.cfg.tim_kp_shift;
      cfg_r[in_ch].ki_shift <= i_desc.cfg.tim_ki_shift;
    end
  end

  assign carrier_sel = coef_select(
      cfg_r[in_ch].rolloff, cfg_r[in_ch].sym_inc[SYM_INC_W-1:BIN_SHIFT]
  );

  always_comb begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      sym_inc[c] = cfg_r[c].sym_inc;
      recip[c] = cfg_r[c].recip;
      kp_shift[c] = cfg_r[c].kp_shift;
      ki_shift[c] = cfg_r[c].ki_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // OPENING MARKER
  // ---------------------------------------------------------------------------
  // The flag leaves with the output whose centre tap holds the opening sample,
  // which is computed when the sixteenth later sample of the carrier arrives.
  logic [LANE_CHANNELS-1:0] mark_pend_r;
  logic [LANE_CHANNELS-1:0] mark_cold_r;
  logic [COUNT_W-1:0] mark_count_r[LANE_CHANNELS];
  logic centre;

  assign centre = take && !i_item.open && mark_pend_r[in_ch] && mark_count_r[in_ch] == 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_pend_r <= '0;
      mark_cold_r <= '0;
      for (int c = 0; c < LANE_CHANNELS; c++) mark_count_r[c] <= '0;
    end else if (take) begin
      if (i_item.open) begin
        mark_pend_r[in_ch]  <= 1'b1;
        mark_cold_r[in_ch]  <= i_item.cold;
        mark_count_r[in_ch] <= COUNT_W'(CENTRE);
      end else if (mark_pend_r[in_ch]) begin
        mark_count_r[in_ch] <= mark_count_r[in_ch] - 1'b1;
        if (centre) mark_pend_r[in_ch] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MATCHED FILTER
  // ---------------------------------------------------------------------------
  typedef struct packed {
    carrier_t carrier;
    logic flag;
    logic cold;
  } fir_meta_t;

  logic in_valid_r;
  lane_ch_t in_ch_r;
  cplx_t in_data_r;
  logic in_flush_r;
  coef_sel_t in_sel_r;
  fir_meta_t in_meta_r;
  coef_t [HALF_TAPS-1:0] coef_r;
  logic [FIR_LATENCY-1:0] fir_valid_r;
  fir_meta_t fir_meta_r[FIR_LATENCY];
  mf_cplx_t fir_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) in_valid_r <= 1'b0;
    else in_valid_r <= take;
  end

  always_ff @(posedge i_clk) begin
    in_ch_r <= in_ch;
    in_data_r <= i_item.data;
    in_flush_r <= i_item.open && i_item.cold;
    in_sel_r <= i_item.open ? open_sel : carrier_sel;
    in_meta_r.carrier <= i_item.carrier;
    in_meta_r.flag <= centre;
    in_meta_r.cold <= mark_cold_r[in_ch];
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HALF_TAPS; k++) begin
      coef_r[k] <= sd_mf_coeffs_pkg::RRC_COEF[in_sel_r[SEL_W-1:BIN_W]][in_sel_r[BIN_W-1:0]][k+COEF_SKIP];
    end
  end

  sd_mf_fir u_fir_re (
      .i_clk   (i_clk),
      .i_valid (in_valid_r),
      .i_ch    (in_ch_r),
      .i_sample(in_data_r.re),
      .i_flush (in_flush_r),
      .i_coef  (coef_r),
      .o_sample(fir_data.re)
  );

  sd_mf_fir u_fir_im (
      .i_clk   (i_clk),
      .i_valid (in_valid_r),
      .i_ch    (in_ch_r),
      .i_sample(in_data_r.im),
      .i_flush (in_flush_r),
      .i_coef  (coef_r),
      .o_sample(fir_data.im)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fir_valid_r <= '0;
    else fir_valid_r <= {fir_valid_r[FIR_LATENCY-2:0], in_valid_r};
  end

  always_ff @(posedge i_clk) begin
    fir_meta_r[0] <= in_meta_r;
    for (int s = 1; s < FIR_LATENCY; s++) fir_meta_r[s] <= fir_meta_r[s-1];
  end

  // ---------------------------------------------------------------------------
  // TIMING LOOP
  // ---------------------------------------------------------------------------
  fir_item_t fir_item;
  strobe_t strobe;
  done_item_t done;
  seq_t [LANE_CHANNELS-1:0] ticket;
  sym_num_t [LANE_CHANNELS-1:0] next_sym;

  assign fir_item.valid = fir_valid_r[FIR_LATENCY-1];
  assign fir_item.carrier = fir_meta_r[FIR_LATENCY-1].carrier;
  assign fir_item.flag = fir_meta_r[FIR_LATENCY-1].flag;
  assign fir_item.cold = fir_meta_r[FIR_LATENCY-1].cold;
  assign fir_item.data = fir_data;

  sd_mf_loop u_loop (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_fir      (fir_item),
      .i_active   (i_active),
      .i_sym_inc  (sym_inc),
      .i_recip    (recip),
      .i_kp_shift (kp_shift),
      .i_ki_shift (ki_shift),
      .i_tcorr    (i_tcorr),
      .i_done     (done),
      .o_strobe   (strobe),
      .o_late_corr(o_late_corr),
      .o_ticket   (ticket),
      .o_next_sym (next_sym)
  );

  // ---------------------------------------------------------------------------
  // INTERPOLATOR
  // ---------------------------------------------------------------------------
  strobe_meta_t out_meta_r[FARROW_LATENCY];
  mf_sample_t [FARROW_TAPS-1:0] taps_re;
  mf_sample_t [FARROW_TAPS-1:0] taps_im;
  logic farrow_valid_re;
  logic farrow_valid_im;
  sample_t out_re;
  sample_t out_im;

  always_comb begin
    for (int k = 0; k < FARROW_TAPS; k++) begin
      taps_re[k] = strobe.taps[k].re;
      taps_im[k] = strobe.taps[k].im;
    end
  end

  sd_mf_farrow u_farrow_re (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (strobe.valid),
      .i_taps  (taps_re),
      .i_frac  (strobe.frac),
      .o_valid (farrow_valid_re),
      .o_sample(out_re)
  );

  sd_mf_farrow u_farrow_im (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (strobe.valid),
      .i_taps  (taps_im),
      .i_frac  (strobe.frac),
      .o_valid (farrow_valid_im),
      .o_sample(out_im)
  );

  always_ff @(posedge i_clk) begin
    out_meta_r[0] <= strobe.meta;
    for (int s = 1; s < FARROW_LATENCY; s++) out_meta_r[s] <= out_meta_r[s-1];
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // The item's symbol number lies below the carrier's next on-time number and
  // at most a few strobes behind it, so its low bits give the rest.
  strobe_meta_t out_meta;
  lane_ch_t out_ch;
  sym_num_t sym_next;
  logic [SYM_W-SYM_LOW_W-1:0] sym_high;

  assign out_meta = out_meta_r[FARROW_LATENCY-1];
  assign out_ch = out_meta.carrier[LANE_CH_W-1:0];
  assign sym_next = next_sym[out_ch];
  assign sym_high = sym_next[SYM_W-1:SYM_LOW_W]
      - (SYM_W - SYM_LOW_W)'(out_meta.sym_low >= sym_next[SYM_LOW_W-1:0]);

  assign o_item.valid = farrow_valid_re;
  assign o_item.carrier = out_meta.carrier;
  assign o_item.mid = out_meta.mid;
  assign o_item.sym = {sym_high, out_meta.sym_low};
  assign o_item.open = out_meta.open;
  assign o_item.cold = out_meta.cold;
  assign o_item.seam = out_meta.seam;
  assign o_item.ticket = out_meta.seam ? ticket[out_ch] : '0;
  assign o_item.data.re = out_re;
  assign o_item.data.im = out_im;

  assign done.valid = farrow_valid_re;
  assign done.ch = out_ch;
  assign done.mid = out_meta.mid;
  assign done.kind = out_meta.kind;
  assign done.epoch = out_meta.epoch;
  assign done.data = o_item.data;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (TAPS % 2 != 1 || TAPS < 3 || TAPS > sd_mf_coeffs_pkg::TAPS) begin : g_taps_check
    $error("sd_mf: SD_MF_TAPS must be odd, from 3 to the taps of the generated table");
  end

  logic [LANE_CHANNELS-1:0] seen_r;
  logic [LANE_CHANNELS-1:0] last_mid_r;
  sym_num_t last_sym_r[LANE_CHANNELS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) seen_r <= '0;
    else if (o_item.valid) begin
      seen_r[out_ch] <= 1'b1;
      last_mid_r[out_ch] <= o_item.mid;
      last_sym_r[out_ch] <= o_item.sym;
    end
  end

  // the descriptor comes with the opening and names the carrier
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item.valid && i_item.open |-> i_desc.carrier == i_item.carrier);

  // the marker is placed before the carrier's next opening
  a_mark_before_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_take |-> !mark_pend_r[in_ch]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item.valid && i_item.cold |-> i_item.open);

  // on-time and mid items alternate, numbered per carrier
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item.valid && seen_r[out_ch] && !(o_item.open && o_item.cold)
        |-> o_item.mid != last_mid_r[out_ch]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item.valid && seen_r[out_ch] && !o_item.mid |-> o_item.sym == last_sym_r[out_ch] + 1'b1);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item.valid && o_item.mid |-> seen_r[out_ch] && o_item.sym == last_sym_r[out_ch]);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item.valid && o_item.open && o_item.cold |-> !o_item.mid);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item.valid && !o_item.seam |-> o_item.ticket == '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_item.valid && o_item.seam |-> !o_item.mid);

  // the rails run in step, and every strobe leaves
  logic [FARROW_LATENCY-1:0] strobe_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) strobe_valid_r <= '0;
    else strobe_valid_r <= {strobe_valid_r[FARROW_LATENCY-2:0], strobe.valid};
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    farrow_valid_re == strobe_valid_r[FARROW_LATENCY-1] && farrow_valid_im == farrow_valid_re);
`endif

endmodule
