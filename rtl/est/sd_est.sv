// Burst estimator, sample ring and payload readout for one lane.
module sd_est
  import sd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  mf_item_t                       i_item,
    input  detection_t                     i_det,
    input  uw_entry_t  [   UW_ENTRIES-1:0] i_uw_table,
    input  logic       [LANE_CHANNELS-1:0] i_active,
    output tcorr_t                         o_tcorr,
    output sym_item_t                      o_sym,
    output burst_hdr_t                     o_hdr
);

  import sd_est_pkg::*;

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_WORDS = LANE_CHANNELS * RING_SYMBOLS / 2;

  // ---------------------------------------------------------------------------
  // INPUT STAGE
  // ---------------------------------------------------------------------------
  logic item_valid_r;
  mf_item_t item_r;
  logic [LANE_CH_W-1:0] item_ch;
  logic write_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_valid_r <= 1'b0;
    end else begin
      item_valid_r <= i_item.valid && i_active[i_item.carrier[LANE_CH_W-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_item.valid && i_active[i_item.carrier[LANE_CH_W-1:0]]) begin
      item_r <= i_item;
    end
  end

  assign item_ch = item_r.carrier[LANE_CH_W-1:0];
  assign write_busy = item_valid_r && item_r.mid;

  // ---------------------------------------------------------------------------
  // PER-CARRIER WRITE STATE
  // ---------------------------------------------------------------------------
  cplx_t on_time_r[LANE_CHANNELS];  // on-time sample waiting for its mid sample
  sym_num_t [LANE_CHANNELS-1:0] wsym_r;  // last symbol written

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        wsym_r[c] <= '1;
      end
    end else if (item_valid_r) begin
      if (item_r.mid) begin
        wsym_r[item_ch] <= item_r.sym;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (item_valid_r && !item_r.mid) begin
      on_time_r[item_ch] <= item_r.data;
    end
  end

  // ---------------------------------------------------------------------------
  // DETECTIONS
  // ---------------------------------------------------------------------------
  det_entry_t det_entry;

  always_comb begin
    det_entry.peak_sym = i_det.peak_sym;
    det_entry.peak_mid = i_det.peak_mid;
    det_entry.metric_early = i_det.metric_early;
    det_entry.metric_peak = i_det.metric_peak;
    det_entry.metric_late = i_det.metric_late;
    det_entry.power = i_det.power;
    det_entry.open_sym = i_det.open_sym;
    det_entry.uw_index = i_det.desc.uw_index;
    det_entry.aperture = i_det.desc.aperture;
    det_entry.desc.seq = i_det.desc.seq;
    det_entry.desc.carrier = i_det.desc.carrier;
    det_entry.desc.modulation = i_det.desc.modulation;
    det_entry.desc.length_m1 = i_det.desc.length_m1;
    det_entry.desc.uw_length = i_det.desc.uw_length;
    det_entry.desc.sym_inc = i_det.desc.cfg.sym_inc;
    det_entry.desc.llr6 = i_det.desc.cfg.llr6;
    det_entry.desc.trk.car_kp_shift = i_det.desc.cfg.car_kp_shift;
    det_entry.desc.trk.car_ki_shift = i_det.desc.cfg.car_ki_shift;
    det_entry.desc.trk.win_tan = i_det.desc.cfg.win_tan;
    det_entry.desc.trk.win_track = i_det.desc.cfg.win_track;
  end

  // ---------------------------------------------------------------------------
  // RING
  // ---------------------------------------------------------------------------
  logic rd_en;
  logic [LANE_CH_W-1:0] rd_ch;
  sym_num_t rd_sym;
  logic [1:0] rd_odd_r;
  logic rd_pending_r;
  logic [6:0] rd_word_next;
  logic [RING_ADDR_W-1:0] addr[2];
  logic en[2];
  logic [MACRO_W-1:0] rdata[2];
  ring_pair_t rd_data;
  ring_sym_t write_word;

  assign rd_word_next   = rd_sym[7:1] + 7'(rd_sym[0]);
  assign write_word.on  = on_time_r[item_ch];
  assign write_word.mid = item_r.data;

  always_comb begin
    if (write_busy) begin
      en[0]   = !item_r.sym[0];
      en[1]   = item_r.sym[0];
      addr[0] = {item_ch, item_r.sym[7:1]};
      addr[1] = {item_ch, item_r.sym[7:1]};
    end else begin
      en[0]   = rd_en;
      en[1]   = rd_en;
      addr[0] = {rd_ch, rd_word_next};
      addr[1] = {rd_ch, rd_sym[7:1]};
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_macro
    sd_ram_sp #(
        .WORDS(MACRO_WORDS),
        .WIDTH(MACRO_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (en[m]),
        .i_we   (write_busy),
        .i_addr (addr[m]),
        .i_wdata(write_word),
        .i_wmask('1),
        .o_rdata(rdata[m])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_en) rd_odd_r[0] <= rd_sym[0];
    if (rd_pending_r) rd_odd_r[1] <= rd_odd_r[0];
  end

  assign rd_data.first  = rd_odd_r[1] ? rdata[1] : rdata[0];
  assign rd_data.second = rd_odd_r[1] ? rdata[0] : rdata[1];

  // ---------------------------------------------------------------------------
  // ESTIMATOR AND READOUT
  // ---------------------------------------------------------------------------
  logic uw_req;
  logic [LANE_CH_W-1:0] uw_ch;
  sym_num_t uw_sym;
  logic uw_grant;
  logic uw_rd_valid;
  logic res_valid;
  est_result_t res;
  logic res_ready;
  logic [DET_PTR_W:0] queued;

  sd_est_calc u_calc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_det_valid (i_det.valid),
      .i_det       (det_entry),
      .i_uw_table  (i_uw_table),
      .i_wsym      (wsym_r),
      .o_rd_req    (uw_req),
      .o_rd_carrier(uw_ch),
      .o_rd_sym    (uw_sym),
      .i_rd_grant  (uw_grant),
      .i_rd_valid  (uw_rd_valid),
      .i_rd_data   (rd_data),
      .o_tcorr     (o_tcorr),
      .o_res_valid (res_valid),
      .o_res       (res),
      .i_res_ready (res_ready),
      .o_queued    (queued)
  );

  sd_est_readout u_readout (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wsym        (wsym_r),
      .i_write_busy  (write_busy),
      .i_seam_valid  (item_valid_r && item_r.seam && !item_r.mid),
      .i_seam_carrier(item_ch),
      .i_seam_ticket (item_r.ticket),
      .i_seam_sym    (item_r.sym),
      .i_uw_req      (uw_req),
      .i_uw_carrier  (uw_ch),
      .i_uw_sym      (uw_sym),
      .o_uw_grant    (uw_grant),
      .o_uw_rd_valid (uw_rd_valid),
      .i_res_valid   (res_valid),
      .i_res         (res),
      .o_res_ready   (res_ready),
      .o_rd_en       (rd_en),
      .o_rd_carrier  (rd_ch),
      .o_rd_sym      (rd_sym),
      .i_rd_data     (rd_data),
      .o_sym         (o_sym),
      .o_hdr         (o_hdr)
  );

  // The segment sums, the opening flags and the high symbol bits are not needed here.
  logic unused_inputs;
  assign unused_inputs = ^{
    i_det.seg_re, i_det.seg_im, item_r.valid, item_r.open, item_r.cold, rd_sym[SYM_W-1:8]
  };

  // Descriptor fields that sd_det sends as zero
  logic unused_desc;
  assign unused_desc = ^{
    i_det.desc.superframe,
    i_det.desc.entry,
    i_det.desc.bank,
    i_det.desc.cfg.enable,
    i_det.desc.cfg.nco_freq,
    i_det.desc.cfg.sym_period,
    i_det.desc.cfg.rolloff,
    i_det.desc.cfg.tim_kp_shift,
    i_det.desc.cfg.tim_ki_shift
  };

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Items of an inactive carrier are dropped, so the order is checked only
  // from the first symbol after a cold opening of an active carrier on.
  logic [LANE_CHANNELS-1:0] resync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) resync_r <= '1;
    else begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        if (!i_active[c] || item_valid_r && item_r.cold && item_ch == LANE_CH_W'(c))
          resync_r[c] <= 1'b1;
        else if (write_busy && item_ch == LANE_CH_W'(c)) resync_r[c] <= 1'b0;
      end
    end
  end

  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_busy && !resync_r[item_ch] |-> item_r.sym == wsym_r[item_ch] + 1'b1)
  else
    $error(
        "ring written out of symbol order: carrier %0d sym %0d after %0d",
        item_ch,
        item_r.sym,
        wsym_r[item_ch]
    );

  a_detection_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_det.valid |-> i_active[i_det.desc.carrier[LANE_CH_W-1:0]])
  else $error("detection of an inactive carrier");

  // The queue keeps only the fields that sd_est reads or sends on
  a_detection_dropped_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_det.valid |-> {
        i_det.desc.superframe,
        i_det.desc.entry,
        i_det.desc.bank,
        i_det.desc.cfg.enable,
        i_det.desc.cfg.nco_freq,
        i_det.desc.cfg.sym_period,
        i_det.desc.cfg.rolloff,
        i_det.desc.cfg.tim_kp_shift,
        i_det.desc.cfg.tim_ki_shift
      } == '0)
  else $error("detection carries a descriptor field that sd_est drops");

  a_correction_per_detection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tcorr.valid |-> queued != 0)
  else $error("correction without a queued detection");
`endif

endmodule
