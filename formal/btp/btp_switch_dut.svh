// Plan unit under the ticket-bank harnesses, with its outputs declared.
  win_rsp_t win_rsp;
  open_req_t [NUM_LANES-1:0] open_req;
  logic [NUM_CARRIERS-1:0] feed;
  logic [NUM_CARRIERS-1:0] active;
  ticket_t ticket;
  time_t now;
  logic [SF_W-1:0] sf_count;
  logic bank;
  logic pending;
  logic busy;
  logic plan_error;
  logic switched;

  sd_btp #(
      .LEAD(LEAD)
  ) u_btp (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run           (run_in),
      .i_sf_ext        (ext_in),
      .i_sf_len        (32'(len_in)),
      .i_sf_delay      (32'(delay_in)),
      .i_sf_strobe     (strobe_in),
      .i_switch_req    (switch_in),
      .i_win           (win_in),
      .o_win           (win_rsp),
      .i_uw_table      (uw_in),
      .i_note          (note_in),
      .i_end           (end_in),
      .i_seq_busy      (busy_in),
      .o_open          (open_req),
      .o_feed          (feed),
      .o_active        (active),
      .o_ticket        (ticket),
      .o_time          (now),
      .o_sf_count      (sf_count),
      .o_bank          (bank),
      .o_switch_pending(pending),
      .o_busy          (busy),
      .o_plan_error    (plan_error),
      .o_plan_switched (switched)
  );
