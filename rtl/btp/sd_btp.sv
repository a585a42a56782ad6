// Burst time plan: superframes, plan banks, apertures, tickets and enables.
module sd_btp
  import sd_pkg::*;
  import sd_btp_pkg::*;
#(
    parameter int unsigned LEAD = BANK_LEAD
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_run,
    input  logic                          i_sf_ext,
    input  logic       [            31:0] i_sf_len,
    input  logic       [            31:0] i_sf_delay,
    input  logic                          i_sf_strobe,
    input  logic                          i_switch_req,
    input  win_req_t                      i_win,
    output win_rsp_t                      o_win,
    input  uw_entry_t  [  UW_ENTRIES-1:0] i_uw_table,
    input  det_note_t  [   NUM_LANES-1:0] i_note,
    input  burst_end_t [   NUM_LANES-1:0] i_end,
    input  logic       [NUM_CARRIERS-1:0] i_seq_busy,
    output open_req_t  [   NUM_LANES-1:0] o_open,
    output logic       [NUM_CARRIERS-1:0] o_feed,
    output logic       [NUM_CARRIERS-1:0] o_active,
    output ticket_t                       o_ticket,
    output time_t                         o_time,
    output logic       [        SF_W-1:0] o_sf_count,
    output logic                          o_bank,
    output logic                          o_switch_pending,
    output logic                          o_busy,
    output logic                          o_plan_error,
    output logic                          o_plan_switched
);

  time_t time_ahead;
  logic decide;
  logic [SF_W-1:0] dec_sf;
  sf_info_t [SF_TAGS-1:0] sf_table;
  logic strobe_error;

  logic rd_en;
  logic rd_bank;
  logic [ENTRY_W-1:0] rd_entry;
  stored_entry_t [1:0] rd_data;
  logic port_busy;
  segment_t [1:0][PLAN_CARRIERS-1:0] seg;
  logic [1:0][PLAN_CARRIERS-1:0] enable;
  logic cfg_rd;
  carrier_t cfg_carrier;
  logic [CFG_WORD_W-1:0] cfg_data;

  cand_t cand;
  time_t [PLAN_CARRIERS-1:0] last_end;
  logic [PLAN_CARRIERS-1:0] last_valid;
  chain_cfg_t [PLAN_CARRIERS-1:0] chain;

  sd_btp_frame #(
      .LEAD(LEAD)
  ) u_frame (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (i_run),
      .i_sf_ext        (i_sf_ext),
      .i_sf_len        (i_sf_len),
      .i_sf_delay      (i_sf_delay),
      .i_sf_strobe     (i_sf_strobe),
      .i_switch_req    (i_switch_req),
      .o_time          (o_time),
      .o_time_ahead    (time_ahead),
      .o_decide        (decide),
      .o_dec_sf        (dec_sf),
      .o_sf_table      (sf_table),
      .o_sf_count      (o_sf_count),
      .o_bank          (o_bank),
      .o_switch_pending(o_switch_pending),
      .o_plan_switched (o_plan_switched),
      .o_strobe_error  (strobe_error)
  );

  sd_btp_bank u_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_shadow     (!o_bank),
      .i_lock       (o_switch_pending),
      .i_win        (i_win),
      .o_win        (o_win),
      .i_rd_en      (rd_en),
      .i_rd_bank    (rd_bank),
      .i_rd_entry   (rd_entry),
      .o_rd_data    (rd_data),
      .o_port_busy  (port_busy),
      .o_seg        (seg),
      .o_enable     (enable),
      .i_cfg_rd     (cfg_rd),
      .i_cfg_bank   (rd_bank),
      .i_cfg_carrier(cfg_carrier),
      .o_cfg_data   (cfg_data)
  );

  sd_btp_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_run         (i_run),
      .i_time_ahead  (time_ahead),
      .i_decide      (decide),
      .i_dec_sf      (dec_sf),
      .i_sf_table    (sf_table),
      .i_strobe_error(strobe_error),
      .i_seg         (seg),
      .i_enable      (enable),
      .i_port_busy   (port_busy),
      .o_rd_en       (rd_en),
      .o_rd_bank     (rd_bank),
      .o_rd_entry    (rd_entry),
      .i_rd_data     (rd_data),
      .o_cfg_rd      (cfg_rd),
      .o_cfg_carrier (cfg_carrier),
      .i_cfg_data    (cfg_data),
      .i_uw_table    (i_uw_table),
      .i_last_end    (last_end),
      .i_last_valid  (last_valid),
      .i_chain       (chain),
      .o_cand        (cand),
      .o_plan_error  (o_plan_error)
  );

  sd_btp_issue u_issue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_run       (i_run),
      .i_time_top  (o_time[TIME_W-1-:AGE_W]),
      .i_cand      (cand),
      .i_seq_busy  (i_seq_busy),
      .i_note      (i_note),
      .i_end       (i_end),
      .o_ticket    (o_ticket),
      .o_open      (o_open),
      .o_feed      (o_feed),
      .o_active    (o_active),
      .o_busy      (o_busy),
      .o_last_end  (last_end),
      .o_last_valid(last_valid),
      .o_chain     (chain)
  );

endmodule
