// Passive tap on the unit boundaries inside a lane, bound into sd_lane.
module sd_top_lane_tap
  import sd_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        lane,
    input chan_item_t  chan,
    input tune_item_t  tune,
    input burst_desc_t tune_desc,
    input mf_item_t    mf_item,
    input detection_t  det,
    input sym_item_t   est_sym,
    input burst_hdr_t  est_hdr,
    input sym_item_t   trk_sym,
    input map_hdr_t    trk_hdr,
    input llr_item_t   llr,
    input dma_hdr_t    llr_hdr
);
  import sd_tb_env_pkg::lane_tap;

  longint now;  // time base, counted as the block counts it
  seq_t open_seq[LANE_CHANNELS];  // ticket of the carrier's latest tuner opening
  bit live = 1'b1;  // cleared in the lanes of the twin block

`ifdef SD_TWIN
  // A bind names a module, not an instance, so the twin's taps find their
  // own place and stay silent, and the tap reports the lanes of u_dut alone.
  initial begin
    string path = $sformatf("%m");
    for (int i = 0; i + 6 <= path.len(); i++) if (path.substr(i, i + 5) == "u_twin") live = 1'b0;
  end
`endif

  always @(posedge clk) begin
    if (!rst_n) now <= 0;
    else now <= now + 1;
  end

  always @(posedge clk) begin
    if (live && lane_tap::enabled) begin
      if (chan.valid) lane_tap::chan_sample(lane, chan, now);
      if (tune.valid) lane_tap::tune_sample(tune, now);
      if (tune.valid && tune.open) open_seq[tune.carrier[LANE_CH_W-1:0]] <= tune_desc.seq;
      if (mf_item.valid) lane_tap::mf_sample(mf_item, now);
      if (mf_item.valid && mf_item.open)
        lane_tap::opening(mf_item.carrier, open_seq[mf_item.carrier[LANE_CH_W-1:0]], mf_item.sym,
                          mf_item.cold);
      if (det.valid) lane_tap::detection(det.desc.carrier, det.desc.seq, det.peak_sym, det.peak_mid, now);
      if (est_sym.valid) lane_tap::est_symbol(est_sym, est_hdr);
      if (trk_sym.valid) lane_tap::trk_symbol(trk_sym, trk_hdr);
      if (llr.valid) lane_tap::llrs(llr, llr_hdr);
    end
  end
endmodule

bind sd_lane sd_top_lane_tap u_lane_tap (
    .clk    (i_clk),
    .rst_n  (i_rst_n),
    .lane   (1'(LANE)),
    .chan   (i_chan),
    .tune     (tune_item),
    .tune_desc(tune_desc),
    .mf_item  (mf_item),
    .det    (det),
    .est_sym(est_sym),
    .est_hdr(est_hdr),
    .trk_sym(trk_sym),
    .trk_hdr(trk_hdr),
    .llr    (o_llr),
    .llr_hdr(o_hdr)
);
