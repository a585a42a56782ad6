// Plan switch harness: sd_btp with a reduced bank lead and superframe length.
module btp_switch_fv
  import sd_pkg::*;
(
    input logic                          clk,
    input logic                          run_in,
    input logic                          switch_in,
    input win_req_t                      win_in,
    input uw_entry_t  [  UW_ENTRIES-1:0] uw_in,
    input det_note_t  [   NUM_LANES-1:0] note_in,
    input burst_end_t [   NUM_LANES-1:0] end_in,
    input logic       [NUM_CARRIERS-1:0] busy_in
);

  localparam int unsigned LEAD = 4;
  localparam int unsigned SF_CLOCKS = 6;
  localparam int unsigned PHASE_W = 3;

  // RESET IN THE FIRST CLOCK
  logic first = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) first <= 1'b0;
  assign rst_n = !first;

  // DUT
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
      .i_sf_ext        (1'b0),
      .i_sf_len        (32'(SF_CLOCKS)),
      .i_sf_delay      (32'(LEAD)),
      .i_sf_strobe     (1'b0),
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

  // ENVIRONMENT
  // RUN rises once and stays; window requests hold until acknowledged.
  logic run_q = 1'b0;
  logic running = 1'b0;
  logic ack_q = 1'b0;
  win_req_t win_q = '0;
  always_ff @(posedge clk) begin
    run_q <= run_in;
    win_q <= win_in;
    ack_q <= win_rsp.ack;
    if (run_in && !first) running <= 1'b1;
  end
  always_comb begin
    if (first) assume (!run_in && !switch_in && !win_in.req);
    if (running) assume (run_in);
    if (!first && win_q.req && !ack_q) assume (win_in == win_q);
    if (!first && ack_q) assume (!win_in.req);
  end

  // REFERENCE: DECISIONS AND BANKS
  // Decisions fall SF_CLOCKS apart from the clock RUN rises. A superframe's
  // registers load LEAD - 1 clocks after its decision, so it shows from LEAD
  // clocks after it.
  logic [7:0] since_run = '0;
  logic [PHASE_W-1:0] phase;
  logic decide;
  logic load;
  logic start;
  logic ref_pending = 1'b0;
  logic ref_flip = 1'b0;  // pending request already given to a decided superframe
  logic ref_active = 1'b0;
  logic ref_decided = 1'b0;
  logic [3:0] ref_bank_of;  // bank decided for superframe number mod 4
  logic [SF_W-1:0] ref_dec_sf = '1;
  logic [SF_W-1:0] k_now;
  logic flip_now;
  logic [SF_W-1:0] target_sf;  // superframe a pending request switches at
  logic idle_switch_q = 1'b0;
  logic pending_q = 1'b0;

  assign phase = PHASE_W'(since_run % SF_CLOCKS);
  assign decide = run_in && (!run_q || (ref_decided && phase == 3'd0 && since_run != 0));
  assign load = run_in && ref_decided && since_run >= LEAD - 1 &&
      phase == PHASE_W'((LEAD - 1) % SF_CLOCKS);
  assign start = run_in && ref_decided && since_run >= LEAD && phase == PHASE_W'(LEAD % SF_CLOCKS);
  assign k_now = run_q ? ref_dec_sf + 1'b1 : '0;
  assign flip_now = load && ref_bank_of[ref_dec_sf[1:0]] != ref_active;

  always_ff @(posedge clk) begin
    pending_q <= pending;
    idle_switch_q <= !run_in && ref_pending;
    if (first) begin
      ref_active  <= 1'b0;
      ref_bank_of <= '0;
    end else begin
      if (run_in) since_run <= (!run_q) ? 8'd1 : since_run + 1'b1;

      if (switch_in && !ref_pending && !flip_now) begin
        ref_pending <= 1'b1;
        // a request in a decision clock counts for the decision after it
        target_sf   <= decide ? k_now + 1'b1 : ref_dec_sf + 1'b1;
      end

      if (!run_in && ref_pending) begin
        ref_active <= !ref_active;
        ref_pending <= 1'b0;
        ref_flip <= 1'b0;
      end
      if (decide) begin
        logic previous;
        previous = run_q ? ref_bank_of[ref_dec_sf[1:0]] : ref_active;
        ref_dec_sf  <= k_now;
        ref_decided <= 1'b1;
        if (ref_pending && !ref_flip) begin
          ref_bank_of[k_now[1:0]] <= !previous;
          ref_flip <= 1'b1;
        end else begin
          ref_bank_of[k_now[1:0]] <= previous;
        end
      end
      if (flip_now) begin
        ref_active <= ref_bank_of[ref_dec_sf[1:0]];
        ref_pending <= 1'b0;
        ref_flip <= 1'b0;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (!first) begin
      // the active bank is the reference's, and it moves only at a switch
      assert (bank == ref_active);
      assert (pending == ref_pending);

      // every ticket carries the bank decided for its superframe
      if (ticket.valid) assert (ticket.bank == ref_bank_of[ticket.superframe[1:0]]);

      // a superframe starts with the bank decided LEAD clocks earlier
      if (start) assert (sf_count == ref_dec_sf && bank == ref_bank_of[ref_dec_sf[1:0]]);

      // a request before a decision switches at that superframe, a later one
      // at the next
      if (switched && !idle_switch_q) assert (sf_count == target_sf);

      // nothing is written to the shadow bank while a switch is pending
      if (win_rsp.ack && win_in.write && !win_rsp.err) assert (!pending_q);

      // reachability: tickets of both banks and a switch while running
      cover (ticket.valid && !ticket.bank);
      cover (ticket.valid && ticket.bank && !ref_pending);
      cover (switched && !idle_switch_q);
      cover (ticket.valid && ticket.superframe == 24'd1 && ticket.bank != ref_bank_of[0]);
    end
  end

endmodule
