// Shelduck-BDM top: 15-carrier MF-TDMA burst demodulator.
module sd_bdm
  import sd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    // ADC samples, one complex sample per clock
    input  logic [       ADC_W-1:0] i_adc_i,
    input  logic [       ADC_W-1:0] i_adc_q,
    input  logic                    i_sf_strobe,
    // APB4 slave
    input  logic                    i_psel,
    input  logic                    i_penable,
    input  logic                    i_pwrite,
    input  logic [  APB_ADDR_W-1:0] i_paddr,
    input  logic [  APB_DATA_W-1:0] i_pwdata,
    input  logic [             3:0] i_pstrb,
    output logic [  APB_DATA_W-1:0] o_prdata,
    output logic                    o_pready,
    output logic                    o_pslverr,
    // AXI4 write master
    output logic [    AXI_ID_W-1:0] o_awid,
    output logic [  AXI_ADDR_W-1:0] o_awaddr,
    output logic [             7:0] o_awlen,
    output logic [             2:0] o_awsize,
    output logic [             1:0] o_awburst,
    output logic [             3:0] o_awcache,
    output logic [             2:0] o_awprot,
    output logic                    o_awvalid,
    input  logic                    i_awready,
    output logic [  AXI_DATA_W-1:0] o_wdata,
    output logic [  AXI_STRB_W-1:0] o_wstrb,
    output logic                    o_wlast,
    output logic                    o_wvalid,
    input  logic                    i_wready,
    input  logic [    AXI_ID_W-1:0] i_bid,
    input  logic [             1:0] i_bresp,
    input  logic                    i_bvalid,
    output logic                    o_bready,
    // status
    output logic                    o_irq,
    output logic [NUM_CARRIERS-1:0] o_carrier_active
);

  // REGISTER OUTPUTS
  logic run;
  logic sf_ext;
  logic [31:0] sf_len;
  logic [31:0] sf_delay;
  logic switch_req;
  fe_cfg_t fe_cfg;
  uw_entry_t [UW_ENTRIES-1:0] uw_table;
  llr_ring_cfg_t [NUM_CARRIERS-1:0] llr_ring;
  rec_ring_cfg_t rec_ring;
  win_req_t win_req;
  win_rsp_t win_rsp;

  // SAMPLE PATH
  logic fe_valid;
  cplx_t fe_data;
  logic [31:0] fe_power;
  logic fe_power_ready;
  cplx_t fe_dc;
  chan_item_t [NUM_LANES-1:0] chan_lane;

  // PLAN AND LANES
  open_req_t [NUM_LANES-1:0] open_req;
  logic [NUM_CARRIERS-1:0] feed;
  logic [NUM_CARRIERS-1:0] active;
  ticket_t ticket;
  time_t now;
  logic [SF_W-1:0] sf_count;
  logic bank;
  logic switch_pending;
  logic plan_busy;
  logic plan_error;
  logic plan_switched;
  outcome_t [NUM_LANES-1:0] miss;
  det_note_t [NUM_LANES-1:0] note;
  llr_item_t [NUM_LANES-1:0] llr;
  dma_hdr_t [NUM_LANES-1:0] hdr;
  burst_end_t [NUM_LANES-1:0] burst_end;
  logic [NUM_LANES-1:0] late_corr;

  // OUTPUT
  logic [NUM_CARRIERS-1:0][RING_OFS_W-1:0] llr_wr;
  logic [15:0] rec_wr;
  logic [NUM_CARRIERS-1:0] seq_busy;
  logic dma_idle;
  logic rec_written;
  logic rec_ring_full;
  logic detected;
  logic dropped;
  logic bus_error;

  sd_fe u_fe (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_adc_i      (i_adc_i),
      .i_adc_q      (i_adc_q),
      .i_cfg        (fe_cfg),
      .o_valid      (fe_valid),
      .o_data       (fe_data),
      .o_power      (fe_power),
      .o_power_ready(fe_power_ready),
      .o_dc         (fe_dc)
  );

  sd_chan u_chan (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fe_valid),
      .i_data (fe_data),
      .o_lane (chan_lane)
  );

  // CARRIER LANES
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    sd_lane #(
        .LANE(lane)
    ) u_lane (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_chan     (chan_lane[lane]),
        .i_open     (open_req[lane]),
        .i_feed     (feed[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .i_active   (active[lane*LANE_CHANNELS+:LANE_CHANNELS]),
        .i_uw_table (uw_table),
        .o_miss     (miss[lane]),
        .o_note     (note[lane]),
        .o_llr      (llr[lane]),
        .o_hdr      (hdr[lane]),
        .o_end      (burst_end[lane]),
        .o_late_corr(late_corr[lane])
    );
  end

  sd_btp u_btp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run),
      .i_sf_ext        (sf_ext),
      .i_sf_len        (sf_len),
      .i_sf_delay      (sf_delay),
      .i_sf_strobe     (i_sf_strobe),
      .i_switch_req    (switch_req),
      .i_win           (win_req),
      .o_win           (win_rsp),
      .i_uw_table      (uw_table),
      .i_note          (note),
      .i_end           (burst_end),
      .i_seq_busy      (seq_busy),
      .o_open          (open_req),
      .o_feed          (feed),
      .o_active        (active),
      .o_ticket        (ticket),
      .o_time          (now),
      .o_sf_count      (sf_count),
      .o_bank          (bank),
      .o_switch_pending(switch_pending),
      .o_busy          (plan_busy),
      .o_plan_error    (plan_error),
      .o_plan_switched (plan_switched)
  );

  sd_dma u_dma (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_llr          (llr),
      .i_hdr          (hdr),
      .i_ticket       (ticket),
      .i_miss         (miss),
      .i_llr_ring     (llr_ring),
      .i_rec_ring     (rec_ring),
      .o_llr_wr       (llr_wr),
      .o_rec_wr       (rec_wr),
      .o_seq_busy     (seq_busy),
      .o_idle         (dma_idle),
      .o_rec_written  (rec_written),
      .o_rec_ring_full(rec_ring_full),
      .o_detected     (detected),
      .o_dropped      (dropped),
      .o_bus_error    (bus_error),
      .o_awid         (o_awid),
      .o_awaddr       (o_awaddr),
      .o_awlen        (o_awlen),
      .o_awsize       (o_awsize),
      .o_awburst      (o_awburst),
      .o_awcache      (o_awcache),
      .o_awprot       (o_awprot),
      .o_awvalid      (o_awvalid),
      .i_awready      (i_awready),
      .o_wdata        (o_wdata),
      .o_wstrb        (o_wstrb),
      .o_wlast        (o_wlast),
      .o_wvalid       (o_wvalid),
      .i_wready       (i_wready),
      .i_bid          (i_bid),
      .i_bresp        (i_bresp),
      .i_bvalid       (i_bvalid),
      .o_bready       (o_bready)
  );

  sd_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .o_prdata        (o_prdata),
      .o_pready        (o_pready),
      .o_pslverr       (o_pslverr),
      .o_run           (run),
      .o_sf_ext        (sf_ext),
      .o_sf_len        (sf_len),
      .o_sf_delay      (sf_delay),
      .o_switch_req    (switch_req),
      .o_fe_cfg        (fe_cfg),
      .o_uw_table      (uw_table),
      .o_llr_ring      (llr_ring),
      .o_rec_ring      (rec_ring),
      .o_win           (win_req),
      .i_win           (win_rsp),
      .i_dma_idle      (dma_idle),
      .i_plan_busy     (plan_busy),
      .i_bank          (bank),
      .i_switch_pending(switch_pending),
      .i_sf_count      (sf_count),
      .i_time          (now),
      .i_fe_power      (fe_power),
      .i_fe_dc         (fe_dc),
      .i_active        (active),
      .i_llr_wr        (llr_wr),
      .i_rec_wr        (rec_wr),
      .i_rec_written   (rec_written),
      .i_rec_ring_full (rec_ring_full),
      .i_detected      (detected),
      .i_dropped       (dropped),
      .i_bus_error     (bus_error),
      .i_plan_switched (plan_switched),
      .i_plan_error    (plan_error),
      .i_power_ready   (fe_power_ready),
      .i_late_corr     (late_corr),
      .o_irq           (o_irq)
  );

  assign o_carrier_active = active;

endmodule
