// Ticket bank harness: the whole sd_btp with a reduced bank lead, both superframe modes.
module btp_switch_fv
  import sd_pkg::*;
  import sd_btp_pkg::*;
(
    input logic                          clk,
    input logic                          run_in,
    input logic                          ext_in,
    input logic       [             7:0] len_in,
    input logic       [             7:0] delay_in,
    input logic                          strobe_in,
    input logic                          switch_in,
    input win_req_t                      win_in,
    input uw_entry_t  [  UW_ENTRIES-1:0] uw_in,
    input det_note_t  [   NUM_LANES-1:0] note_in,
    input burst_end_t [   NUM_LANES-1:0] end_in,
    input logic       [NUM_CARRIERS-1:0] busy_in,
    input logic       [        SF_W-1:0] sf_k
);

  // SIZES
  // Carriers 0 and 1 are the only ones enabled in either bank, with at most
  // two entries per superframe. The other 14 pointers still walk every
  // superframe behind them. LEAD and the entry count are chosen so that a
  // pointer keeps up with the decisions (see LAG below).
  localparam int unsigned LEAD = 32;
  localparam int unsigned USED = 2;
  localparam int unsigned COUNT_MAX = 2;
  localparam int unsigned LAG_MAX = 2;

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

  // ENVIRONMENT
  // RUN rises once and stays. Mode, SF_LEN and SF_DELAY hold from the start.
  // Window requests hold until answered.
  logic run_q = 1'b0;
  logic running = 1'b0;
  logic ack_q = 1'b0;
  win_req_t win_q = '0;
  logic ext_q = 1'b0;
  logic [7:0] len_q = '0;
  logic [7:0] delay_q = '0;
  logic [SF_W-1:0] k_q = '0;

  always_ff @(posedge clk) begin
    run_q   <= run_in;
    win_q   <= win_in;
    ack_q   <= win_rsp.ack;
    ext_q   <= ext_in;
    len_q   <= len_in;
    delay_q <= delay_in;
    k_q     <= sf_k;
    if (run_in && !first) running <= 1'b1;
  end

  always_comb begin
    if (first) assume (!run_in && !switch_in && !win_in.req);
    if (running) assume (run_in);
    if (!first) assume (ext_in == ext_q && len_in == len_q && delay_in == delay_q && sf_k == k_q);
    if (!first && win_q.req && !ack_q) assume (win_in == win_q);
    if (!first && ack_q) assume (!win_in.req);
  end

  // Plan content, held by the window's flops: only the used carriers are
  // enabled, and their segments hold at most COUNT_MAX entries.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (c >= USED) assume (!u_btp.u_bank.enable_r[b][c]);
        if (c < USED) assume (u_btp.u_bank.seg_r[b][c].count <= 11'(COUNT_MAX));
      end
    end
  end

  // REFERENCE
  // K is one superframe number, chosen freely. The reference keeps the bank
  // decided for the latest superframe K, and counts decisions up to 4.
  logic k_valid = 1'b0;
  logic k_bank = 1'b0;
  logic [2:0] decisions = '0;
  logic [SF_W-1:0] dec_sf;
  logic [SF_W-1:0] lag_k;

  assign dec_sf = u_btp.u_frame.dec_sf_r;
  assign lag_k  = dec_sf - sf_k;

  always_ff @(posedge clk) begin
    if (!first && u_btp.u_frame.decide) begin
      if (decisions != 3'd4) decisions <= decisions + 1'b1;
      if (u_btp.u_frame.dec_k == sf_k) begin
        k_valid <= 1'b1;
        k_bank  <= u_btp.u_frame.bank_k;
      end
    end
  end

  // Pointers that have moved to a superframe since RUN rose
  logic [NUM_CARRIERS-1:0] entered = '0;

  always_ff @(posedge clk) begin
    if (!first && u_btp.u_fetch.job &&
        u_btp.u_fetch.job_ptr_nxt.superframe != u_btp.u_fetch.job_ptr.superframe) begin
      entered[u_btp.u_fetch.job_carrier] <= 1'b1;
    end
  end

  // LAG
  // A pointer of a used carrier trails the latest decision by LAG_MAX
  // superframes at most, so the table of four still holds the bank of every
  // superframe it can move to.
  logic [NUM_CARRIERS-1:0][SF_W-1:0] lag;
  logic [NUM_CARRIERS-1:0] lag_ok;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      lag[c] = dec_sf - u_btp.u_fetch.ptr_r[c].superframe;
      lag_ok[c] = c >= USED || !entered[c] ||
          (lag[c] <= SF_W'(LAG_MAX) && lag[c] < SF_W'(decisions));
    end
  end

`ifdef LAG_ASSUMED
  always_comb begin
    if (!first) assume (&lag_ok);
  end
`else
  always_comb begin
    if (!first) assert (&lag_ok);
  end
`endif

  // INVARIANTS
  ptr_state_t [NUM_CARRIERS-1:0] state;
  ptr_t [NUM_CARRIERS-1:0] ptr;
  cand_t cand;
  logic [SF_W-1:0] cand_lag;

  assign state = u_btp.u_fetch.state_r;
  assign ptr = u_btp.u_fetch.ptr_r;
  assign cand = u_btp.u_fetch.cand_r;
  assign cand_lag = dec_sf - cand.ptr.superframe;

  always_comb begin
    if (!first) begin
      // decisions since RUN, and the reference of superframe K
      assert (u_btp.u_frame.run_r == running);
      assert (decisions <= 3'd4);
      if (!running) assert (decisions == 3'd0);
      if (decisions != 3'd4) assert (dec_sf == SF_W'(decisions) - 1'b1);
      if (lag_k < SF_W'(decisions)) assert (k_valid);
      if (k_valid && lag_k <= SF_W'(3)) begin
        assert (u_btp.u_frame.table_r[sf_k[SF_TAG_W-1:0]].bank == k_bank);
      end

      // pointers
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!entered[c]) begin
          assert (ptr[c].superframe == '1 && ptr[c].left == '0);
          assert (state[c] == PTR_WAIT || state[c] == PTR_ADV);
        end
        if (c >= USED) begin
          assert (ptr[c].left == '0);
          assert (state[c] == PTR_WAIT || state[c] == PTR_ADV);
        end
        if (entered[c] && c < USED && ptr[c].superframe == sf_k) begin
          assert (k_valid && ptr[c].bank == k_bank);
        end
      end

      // pipeline: only used carriers, one entry each, in state PTR_BUSY
      for (int s = 1; s <= 8; s++) begin
        if (u_btp.u_fetch.valid_r[s]) begin
          assert (u_btp.u_fetch.stage_carrier_r[s] < carrier_t'(USED));
          assert (state[u_btp.u_fetch.stage_carrier_r[s]] == PTR_BUSY);
          for (int t = s + 1; t <= 8; t++) begin
            if (u_btp.u_fetch.valid_r[t]) begin
              assert (u_btp.u_fetch.stage_carrier_r[t] != u_btp.u_fetch.stage_carrier_r[s]);
            end
          end
        end
      end
      for (int c = 0; c < USED; c++) begin
        logic in_pipe;
        in_pipe = 1'b0;
        for (int s = 1; s <= 8; s++) begin
          in_pipe = in_pipe || (u_btp.u_fetch.valid_r[s] && u_btp.u_fetch.stage_carrier_r[s] == carrier_t'(c));
        end
        assert ((state[c] == PTR_BUSY) == in_pipe);
        if (state[c] == PTR_BUSY || state[c] == PTR_SLOT || ptr[c].left != '0) assert (entered[c]);
      end

      // the picked pointer is a copy of its carrier's pointer
      if (u_btp.u_fetch.pick_valid_r && state[u_btp.u_fetch.pick_carrier_r] == PTR_ADV) begin
        assert (u_btp.u_fetch.pick_ptr_r == ptr[u_btp.u_fetch.pick_carrier_r]);
      end

      // scan and due selection
      assert (u_btp.u_fetch.scan_hot_r == NUM_CARRIERS'(1) << u_btp.u_fetch.scan_r);
      assert ((u_btp.u_fetch.sel_ptr_r & (u_btp.u_fetch.sel_ptr_r - 1'b1)) == '0);
      assert (u_btp.u_fetch.sel_valid_r == |u_btp.u_fetch.sel_ptr_r);
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (u_btp.u_fetch.sel_ptr_r[c]) assert (c < USED && entered[c] && state[c] == PTR_ADV);
      end

      // the candidate
      if (cand.valid) begin
        assert (cand.carrier < carrier_t'(USED));
        assert (cand_lag <= SF_W'(LAG_MAX + 1) && cand_lag < SF_W'(decisions));
        if (cand.ptr.superframe == sf_k) assert (k_valid && cand.ptr.bank == k_bank);
      end
    end
  end

  // PROPERTY
  // Every ticket carries the bank decided for its superframe.
  always_comb begin
    if (!first && ticket.valid && ticket.superframe == sf_k) begin
      assert (k_valid && ticket.bank == k_bank);
    end
  end

  // REACHABILITY
  always_comb begin
    if (!first) begin
      cover (ticket.valid && ext_in && ticket.superframe == 24'd1 && ticket.bank);
      cover (ticket.valid && !ext_in && ticket.superframe == 24'd1 && ticket.bank);
      cover (ticket.valid && ticket.carrier == 4'd1 && ticket.superframe == 24'd0 && !ticket.bank);
      cover (switched && ext_in);
      cover (switched && !ext_in);
    end
  end

endmodule
