// AXI4 write master for LLR rings and the record ring, with the record sequencer.
module sd_dma
  import sd_pkg::*;
  import sd_dma_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  llr_item_t     [   NUM_LANES-1:0]                 i_llr,
    input  dma_hdr_t      [   NUM_LANES-1:0]                 i_hdr,
    input  ticket_t                                          i_ticket,
    input  outcome_t      [   NUM_LANES-1:0]                 i_miss,
    input  llr_ring_cfg_t [NUM_CARRIERS-1:0]                 i_llr_ring,
    input  rec_ring_cfg_t                                    i_rec_ring,
    output logic          [NUM_CARRIERS-1:0][RING_OFS_W-1:0] o_llr_wr,
    output logic          [            15:0]                 o_rec_wr,
    output logic          [NUM_CARRIERS-1:0]                 o_seq_busy,
    output logic                                             o_idle,
    output logic                                             o_rec_written,
    output logic                                             o_rec_ring_full,
    output logic                                             o_detected,
    output logic                                             o_dropped,
    output logic                                             o_bus_error,
    // AXI4 write master
    output logic          [    AXI_ID_W-1:0]                 o_awid,
    output logic          [  AXI_ADDR_W-1:0]                 o_awaddr,
    output logic          [             7:0]                 o_awlen,
    output logic          [             2:0]                 o_awsize,
    output logic          [             1:0]                 o_awburst,
    output logic          [             3:0]                 o_awcache,
    output logic          [             2:0]                 o_awprot,
    output logic                                             o_awvalid,
    input  logic                                             i_awready,
    output logic          [  AXI_DATA_W-1:0]                 o_wdata,
    output logic          [  AXI_STRB_W-1:0]                 o_wstrb,
    output logic                                             o_wlast,
    output logic                                             o_wvalid,
    input  logic                                             i_wready,
    input  logic          [    AXI_ID_W-1:0]                 i_bid,
    input  logic          [             1:0]                 i_bresp,
    input  logic                                             i_bvalid,
    output logic                                             o_bready
);

  // ---------------------------------------------------------------------------
  // LANE PACKERS
  // ---------------------------------------------------------------------------
  desc_push_t   [   NUM_LANES-1:0]                         desc;
  drop_note_t   [   NUM_LANES-1:0]                         drop;
  hdr_note_t    [   NUM_LANES-1:0]                         hdr_note;
  seq_outcome_t [   NUM_LANES-1:0]                         lane_outcome;
  est_entry_t   [   NUM_LANES-1:0]                         est;
  alloc_entry_t [   NUM_LANES-1:0]                         alloc;
  logic         [   NUM_LANES-1:0][        AXI_DATA_W-1:0] rd_data;
  logic         [   NUM_LANES-1:0]                         lane_idle;
  logic         [NUM_CARRIERS-1:0]                         desc_full;
  logic         [NUM_CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] slot_dropped;
  logic         [NUM_CARRIERS-1:0][           VWORD_W-1:0] done_word;
  logic         [NUM_CARRIERS-1:0][           VWORD_W-1:0] out_word;
  logic         [   NUM_LANES-1:0]                         rd_en;
  logic         [  LANE_CAR_W-1:0]                         rd_carrier;
  logic         [     VWORD_W-1:0]                         rd_word;
  logic         [   NUM_LANES-1:0]                         tab_rd;
  logic         [  TAB_ADDR_W-1:0]                         tab_addr;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    sd_dma_pack #(
        .LANE(lane)
    ) u_pack (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_llr         (i_llr[lane]),
        .i_hdr         (i_hdr[lane]),
        .i_ring        (i_llr_ring[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .o_llr_wr      (o_llr_wr[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .o_desc        (desc[lane]),
        .i_desc_full   (desc_full[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .o_drop        (drop[lane]),
        .i_slot_dropped(slot_dropped[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .o_done_word   (done_word[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .i_out_word    (out_word[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .i_rd_en       (rd_en[lane]),
        .i_rd_carrier  (rd_carrier),
        .i_rd_word     (rd_word),
        .o_rd_data     (rd_data[lane]),
        .o_hdr_note    (hdr_note[lane]),
        .o_outcome     (lane_outcome[lane]),
        .i_tab_rd      (tab_rd[lane]),
        .i_tab_addr    (tab_addr),
        .o_est         (est[lane]),
        .o_alloc       (alloc[lane]),
        .o_idle        (lane_idle[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // RECORD SEQUENCER
  // ---------------------------------------------------------------------------
  seq_outcome_t                  axi_outcome;
  rec_buf_t                      rec;
  logic         [           1:0] rec_beat;
  logic         [AXI_DATA_W-1:0] rec_word;
  logic                          rec_take;
  logic                          rec_ack;
  logic                          seq_idle;
  logic                          axi_idle;

  sd_dma_seq u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ticket       (i_ticket),
      .i_miss         (i_miss),
      .i_lane_outcome (lane_outcome),
      .i_axi_outcome  (axi_outcome),
      .i_hdr_note     (hdr_note),
      .i_rec_ring     (i_rec_ring),
      .i_llr_ring     (i_llr_ring),
      .o_tab_rd       (tab_rd),
      .o_tab_addr     (tab_addr),
      .i_est          (est),
      .i_alloc        (alloc),
      .o_rec          (rec),
      .i_rec_beat     (rec_beat),
      .o_rec_word     (rec_word),
      .i_rec_take     (rec_take),
      .i_rec_ack      (rec_ack),
      .o_rec_wr       (o_rec_wr),
      .o_busy         (o_seq_busy),
      .o_rec_ring_full(o_rec_ring_full),
      .o_idle         (seq_idle),
      .o_pop          (),
      .o_pop_carrier  (),
      .o_pop_seq      ()
  );

  // ---------------------------------------------------------------------------
  // AXI MASTER
  // ---------------------------------------------------------------------------
  sd_dma_axi u_axi (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_llr_ring    (i_llr_ring),
      .i_desc        (desc),
      .o_desc_full   (desc_full),
      .i_drop        (drop),
      .o_slot_dropped(slot_dropped),
      .i_done_word   (done_word),
      .o_out_word    (out_word),
      .o_rd_en       (rd_en),
      .o_rd_carrier  (rd_carrier),
      .o_rd_word     (rd_word),
      .i_rd_data     (rd_data),
      .i_rec         (rec),
      .o_rec_beat    (rec_beat),
      .i_rec_word    (rec_word),
      .o_rec_take    (rec_take),
      .o_rec_ack     (rec_ack),
      .o_outcome     (axi_outcome),
      .o_rec_written (o_rec_written),
      .o_detected    (o_detected),
      .o_dropped     (o_dropped),
      .o_bus_error   (o_bus_error),
      .o_idle        (axi_idle),
      .o_awid        (o_awid),
      .o_awaddr      (o_awaddr),
      .o_awlen       (o_awlen),
      .o_awsize      (o_awsize),
      .o_awburst     (o_awburst),
      .o_awcache     (o_awcache),
      .o_awprot      (o_awprot),
      .o_awvalid     (o_awvalid),
      .i_awready     (i_awready),
      .o_wdata       (o_wdata),
      .o_wstrb       (o_wstrb),
      .o_wlast       (o_wlast),
      .o_wvalid      (o_wvalid),
      .i_wready      (i_wready),
      .i_bid         (i_bid),
      .i_bresp       (i_bresp),
      .i_bvalid      (i_bvalid),
      .o_bready      (o_bready)
  );

  assign o_idle = seq_idle && axi_idle && lane_idle == '1;

endmodule
