// One carrier lane: tuner to demapper for eight channels.
module sd_lane
  import sd_pkg::*;
#(
    parameter int LANE = 0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  chan_item_t                   i_chan,
    input  open_req_t                    i_open,
    input  logic [LANE_CHANNELS-1:0]     i_feed,
    input  logic [LANE_CHANNELS-1:0]     i_active,
    input  uw_entry_t [UW_ENTRIES-1:0]   i_uw_table,
    output outcome_t                     o_miss,
    output det_note_t                    o_note,
    output llr_item_t                    o_llr,
    output dma_hdr_t                     o_hdr,
    output burst_end_t                   o_end,
    output logic                         o_late_corr
);

  tune_item_t tune_item;
  burst_desc_t tune_desc;
  logic tune_open;
  mf_item_t mf_item;
  tcorr_t tcorr;
  detection_t det;
  sym_item_t est_sym;
  burst_hdr_t est_hdr;
  sym_item_t trk_sym;
  map_hdr_t trk_hdr;

  // FRONT
  sd_tune #(
      .LANE(LANE)
  ) u_tune (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_chan  (i_chan),
      .i_open  (i_open),
      .i_feed  (i_feed),
      .i_active(i_active),
      .o_item  (tune_item),
      .o_desc  (tune_desc)
  );

  sd_mf u_mf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_item     (tune_item),
      .i_desc     (tune_desc),
      .i_active   (i_active),
      .i_tcorr    (tcorr),
      .o_item     (mf_item),
      .o_late_corr(o_late_corr)
  );

  // DETECTION AND ESTIMATION
  assign tune_open = tune_item.valid && tune_item.open;

  sd_det u_det (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_item    (mf_item),
      .i_open    (tune_open),
      .i_desc    (tune_desc),
      .i_uw_table(i_uw_table),
      .i_active  (i_active),
      .o_det     (det),
      .o_miss    (o_miss),
      .o_note    (o_note)
  );

  sd_est u_est (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_item    (mf_item),
      .i_det     (det),
      .i_uw_table(i_uw_table),
      .i_active  (i_active),
      .o_tcorr   (tcorr),
      .o_sym     (est_sym),
      .o_hdr     (est_hdr)
  );

  // BACK
  sd_trk u_trk (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_sym   (est_sym),
      .i_hdr   (est_hdr),
      .i_active(i_active),
      .o_sym   (trk_sym),
      .o_hdr   (trk_hdr)
  );

  sd_map u_map (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_sym  (trk_sym),
      .i_hdr  (trk_hdr),
      .o_llr  (o_llr),
      .o_hdr  (o_hdr),
      .o_end  (o_end)
  );

endmodule
