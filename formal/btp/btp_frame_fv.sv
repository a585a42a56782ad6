// Plan switch harness: superframe timer and bank window at a reduced bank lead, both modes.
module btp_frame_fv
  import sd_pkg::*;
  import sd_btp_pkg::*;
(
    input logic                   clk,
    input logic                   run_in,
    input logic                   ext_in,
    input logic     [        3:0] len_in,
    input logic     [        3:0] delay_in,
    input logic                   strobe_in,
    input logic                   switch_in,
    input win_req_t               win_in,
    input logic                   rd_en_in,
    input logic                   rd_bank_in,
    input logic     [ENTRY_W-1:0] rd_entry_in,
    input logic                   cfg_rd_in,
    input carrier_t               cfg_carrier_in
);

  // SIZES
  // The lead is 4 clocks instead of 16,384. SF_LEN and SF_DELAY are free
  // below 16, so superframes of 4 to 15 clocks cover a length below the lead,
  // equal to it and longer, and strobes, requests and decisions meet in every
  // order. Counters, time base and tables keep their full widths.
  localparam int unsigned LEAD = 4;

  // RESET IN THE FIRST CLOCK
  logic first = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) first <= 1'b0;
  assign rst_n = !first;

  // DUT
  time_t now;
  time_t now_ahead;
  logic decide;
  logic [SF_W-1:0] dec_sf;
  sf_info_t [SF_TAGS-1:0] sf_table;
  logic [SF_W-1:0] sf_count;
  logic bank;
  logic pending;
  logic switched;
  logic strobe_error;
  win_rsp_t win_rsp;
  stored_entry_t [1:0] rd_data;
  logic port_busy;
  segment_t [1:0][NUM_CARRIERS-1:0] seg;
  logic [1:0][NUM_CARRIERS-1:0] enable;
  logic [CFG_WORD_W-1:0] cfg_data;

  sd_btp_frame #(
      .LEAD(LEAD)
  ) u_frame (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run           (run_in),
      .i_sf_ext        (ext_in),
      .i_sf_len        (32'(len_in)),
      .i_sf_delay      (32'(delay_in)),
      .i_sf_strobe     (strobe_in),
      .i_switch_req    (switch_in),
      .o_time          (now),
      .o_time_ahead    (now_ahead),
      .o_decide        (decide),
      .o_dec_sf        (dec_sf),
      .o_sf_table      (sf_table),
      .o_sf_count      (sf_count),
      .o_bank          (bank),
      .o_switch_pending(pending),
      .o_plan_switched (switched),
      .o_strobe_error  (strobe_error)
  );

  // The engine side of the bank is free, except that it never reads while
  // the window holds the port, as sd_btp_fetch guarantees.
  sd_btp_bank u_bank (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_shadow     (!bank),
      .i_lock       (pending),
      .i_win        (win_in),
      .o_win        (win_rsp),
      .i_rd_en      (rd_en_in && !port_busy),
      .i_rd_bank    (rd_bank_in),
      .i_rd_entry   (rd_entry_in),
      .o_rd_data    (rd_data),
      .o_port_busy  (port_busy),
      .o_seg        (seg),
      .o_enable     (enable),
      .i_cfg_rd     (cfg_rd_in && !port_busy),
      .i_cfg_bank   (rd_bank_in),
      .i_cfg_carrier(cfg_carrier_in),
      .o_cfg_data   (cfg_data)
  );

  // ENVIRONMENT
  // RUN rises once and stays, and the mode and settings hold while it is
  // set. Window requests hold until answered.
  logic run_q = 1'b0;
  logic running = 1'b0;
  logic ack_q = 1'b0;
  win_req_t win_q = '0;
  logic ext_q = 1'b0;
  logic [3:0] len_q = '0;
  logic [3:0] delay_q = '0;

  always_ff @(posedge clk) begin
    run_q   <= run_in;
    win_q   <= win_in;
    ack_q   <= win_rsp.ack;
    ext_q   <= ext_in;
    len_q   <= len_in;
    delay_q <= delay_in;
    if (run_in && !first) running <= 1'b1;
  end

`ifdef FORMAL
  always_comb begin
    if (first) assume (!run_in && !switch_in && !win_in.req);
    if (running) assume (run_in);
    if (!first) assume (ext_in == ext_q && len_in == len_q && delay_in == delay_q);
    if (!first && win_q.req && !ack_q) assume (win_in == win_q);
    if (!first && ack_q) assume (!win_in.req);
  end
`else
  assume property (@(posedge clk) first |-> !run_in && !switch_in && !win_in.req);
  assume property (@(posedge clk) running |-> run_in);
  assume property (@(posedge clk)
      !first |-> ext_in == ext_q && len_in == len_q && delay_in == delay_q);
  assume property (@(posedge clk) !first && win_q.req && !ack_q |-> win_in == win_q);
  assume property (@(posedge clk) !first && ack_q |-> !win_in.req);
`endif

  // REFERENCE
  // Decisions: in internal mode one in the clock RUN rises and then every
  // SF_LEN clocks, in external mode SF_DELAY - LEAD clocks after a strobe
  // that found no announced superframe. A superframe starts LEAD clocks
  // after its decision.
  logic [4:0] len_c;
  logic [4:0] delay_c;
  logic [4:0] gap_r = '0;  // internal mode, clocks since the last decision
  logic announced_r = 1'b0;
  logic [4:0] wait_r = '0;  // external mode, clocks left to the decision
  logic waiting_r = 1'b0;
  logic [2:0] lead_r = '0;  // clocks since the decision, while it waits
  logic leading_r = 1'b0;
  logic strobe_ok;
  logic ref_decide;
  logic ref_start;

  assign len_c = (len_in < 4'(LEAD)) ? 5'(LEAD) : 5'(len_in);
  assign delay_c = (delay_in < 4'(LEAD)) ? 5'(LEAD) : 5'(delay_in);
  assign strobe_ok = run_in && ext_in && strobe_in && !announced_r;
  assign ref_start = run_in && leading_r && lead_r == 3'(LEAD - 2);
  assign ref_decide = run_in && (ext_in ?
      ((waiting_r && wait_r == 5'd1) || (strobe_ok && delay_c == 5'(LEAD))) :
      (!run_q || gap_r == len_c - 1'b1));

  always_ff @(posedge clk) begin
    if (!first && run_in) begin
      gap_r <= ref_decide ? 5'd0 : gap_r + 1'b1;
      if (ref_start) begin
        leading_r   <= 1'b0;
        announced_r <= 1'b0;
      end
      if (strobe_ok) begin
        announced_r <= 1'b1;
        waiting_r <= delay_c != 5'(LEAD);
        wait_r <= delay_c - 5'(LEAD);
      end else if (waiting_r) begin
        wait_r <= wait_r - 1'b1;
        if (wait_r == 5'd1) waiting_r <= 1'b0;
      end
      if (ref_decide) begin
        leading_r <= 1'b1;
        lead_r <= '0;
      end else if (leading_r) begin
        lead_r <= lead_r + 1'b1;
      end
    end
  end

  // Banks: a request before a decision flips the bank of that decision's
  // superframe unless a flip is already decided, and the switch clears the
  // request at that superframe's start. A request while one is pending or in
  // the clock of the switch has no effect.
  logic ref_pending = 1'b0;
  logic ref_flip = 1'b0;  // the request has its decision
  logic ref_active = 1'b0;
  logic ref_dec_bank = 1'b0;
  logic [SF_W-1:0] ref_dec_sf = '1;
  logic [SF_W-1:0] target_sf = '0;  // superframe the request switches at
  logic ref_decided = 1'b0;
  logic ref_switch;
  logic idle_switch;
  logic idle_q = 1'b0;
  logic ref_switched_q = 1'b0;  // clock of the switch

  assign ref_switch  = ref_start && ref_dec_bank != ref_active;
  assign idle_switch = !run_in && ref_pending;

  always_ff @(posedge clk) begin
    idle_q <= idle_switch;
    ref_switched_q <= !first && (idle_switch || ref_switch);
    if (!first) begin
      if (switch_in && !ref_pending && !ref_switched_q) ref_pending <= 1'b1;
      if (!run_in) begin
        ref_dec_bank <= ref_active;
        if (idle_switch) begin
          ref_active <= !ref_active;
          ref_dec_bank <= !ref_active;
          ref_pending <= 1'b0;
          ref_flip <= 1'b0;
        end
      end
      if (ref_decide) begin
        ref_decided <= 1'b1;
        ref_dec_sf  <= run_q ? ref_dec_sf + 1'b1 : '0;
        if (ref_pending && !ref_flip) begin
          ref_dec_bank <= !ref_active;
          ref_flip <= 1'b1;
          target_sf <= run_q ? ref_dec_sf + 1'b1 : '0;
        end else begin
          ref_dec_bank <= ref_flip ? ref_dec_bank : ref_active;
        end
      end
      if (ref_switch) begin
        ref_active <= ref_dec_bank;
        ref_pending <= 1'b0;
        ref_flip <= 1'b0;
      end
    end
  end

  // PROPERTIES
  logic pending_q = 1'b0;
  logic strobe_bad_q = 1'b0;
  logic switch_q = 1'b0;

  always_ff @(posedge clk) begin
    pending_q <= pending;
    strobe_bad_q <= !first && run_in && ext_in && strobe_in && announced_r;
    switch_q <= !first && ref_switch;
  end

  // A request is taken when no switch is pending and the switch is not in
  // this clock. Every switch must use up one taken request.
  logic taken_r = 1'b0;
  logic switched_q = 1'b0;

  always_ff @(posedge clk) begin
    switched_q <= !first && switched;
    if (!first && switched) taken_r <= 1'b0;
    if (!first && switch_in && !pending && !switched) taken_r <= 1'b1;
  end

  logic refused;
  logic written;

  assign refused = win_rsp.ack && win_q.write && win_rsp.err;
  assign written = win_rsp.ack && win_q.write && !win_rsp.err;

`ifdef FORMAL
  always_comb begin
    if (!first) begin
      // decisions and starts come exactly when the reference has them
      assert (decide == ref_decide);
      assert (u_frame.start_now == ref_start);

      // the active bank and the request flag are the reference's
      assert (bank == ref_active);
      assert (pending == ref_pending);

      // the decided superframe and bank, and the bank in its table entry
      if (ref_decided) begin
        assert (dec_sf == ref_dec_sf);
        assert (u_frame.dec_bank_r == ref_dec_bank);
        assert (sf_table[ref_dec_sf[SF_TAG_W-1:0]].bank == ref_dec_bank);
      end

      // a switch lands on the superframe of the first decision after the
      // request, and only there
      assert (switched == (idle_q || switch_q));
      if (switched && !idle_q) assert (sf_count == target_sf);

      // one switch per taken request, and no pending span starts in the
      // clock of a switch
      if (switched) assert (taken_r);
      if (switched_q) assert (!pending);

      // the shadow bank takes no write while a switch is pending
      if (written) assert (!pending_q);

      // strobes: one announced superframe at a time
      assert (strobe_error == strobe_bad_q);

      // reachability in both modes
      cover (switched && !idle_q && ext_in && delay_in > 4'(LEAD));
      cover (switched && !idle_q && !ext_in && len_in > 4'(LEAD));
      cover (switched && idle_q);
      cover (switched && switch_in);
      cover (strobe_error);
      cover (refused);
    end
  end
`else
  // The same properties for simulation.
  assert property (@(posedge clk) disable iff (first) decide == ref_decide);
  assert property (@(posedge clk) disable iff (first) u_frame.start_now == ref_start);
  assert property (@(posedge clk) disable iff (first) bank == ref_active);
  assert property (@(posedge clk) disable iff (first) pending == ref_pending);
  assert property (@(posedge clk) disable iff (first) ref_decided |-> dec_sf == ref_dec_sf);
  assert property (@(posedge clk) disable iff (first)
      ref_decided |-> u_frame.dec_bank_r == ref_dec_bank);
  assert property (@(posedge clk) disable iff (first)
      ref_decided |-> sf_table[ref_dec_sf[SF_TAG_W-1:0]].bank == ref_dec_bank);
  assert property (@(posedge clk) disable iff (first) switched == (idle_q || switch_q));
  assert property (@(posedge clk) disable iff (first) switched && !idle_q |-> sf_count == target_sf);
  assert property (@(posedge clk) disable iff (first) switched |-> taken_r);
  assert property (@(posedge clk) disable iff (first) switched |=> !pending);
  assert property (@(posedge clk) disable iff (first) written |-> !pending_q);
  assert property (@(posedge clk) disable iff (first) strobe_error == strobe_bad_q);
`endif

endmodule
