// Ticket bank harness: the whole sd_btp with a reduced bank lead, both superframe modes.

// A group of invariants that another task of btp_switch.sby proves is assumed.
`ifdef TIMER_PROVED
`define TIMER_CHECK assume
`else
`define TIMER_CHECK assert
`endif
`ifdef SHAPE_PROVED
`define SHAPE_CHECK assume
`else
`define SHAPE_CHECK assert
`endif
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
    input logic       [        SF_W-1:0] sf_k      // superframe K, held for the run
);

  // SIZES
  // Carriers 0 and 1 are the only ones enabled in either bank, with at most
  // two entries per superframe. The other 14 pointers still walk every
  // superframe behind them. LEAD and the entry count are chosen so that a
  // pointer keeps up with the decisions (see LAG below).
  localparam int unsigned LEAD = 64;
  localparam int unsigned USED = 2;
  localparam int unsigned COUNT_MAX = 2;
  localparam int unsigned LAG_MAX = 2;
  localparam int unsigned ADV_MAX = 12;  // clocks in PTR_ADV before the job
  localparam int unsigned BUDGET = LEAD - 2;
  localparam int unsigned SCAN_MARGIN = LEAD - 17;

  // RESET IN THE FIRST CLOCK
  logic first = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) first <= 1'b0;
  assign rst_n = !first;

  // DUT
  `include "btp_switch_dut.svh"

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
    running <= !first && (running || run_in);
  end

  // The settings reach the superframe timer two clocks after they are set.
  logic [1:0] settle = '0;
  always_ff @(posedge clk) settle <= first ? 2'd0 : settle + 2'(settle != 2'd3);

  always_comb begin
    if (first) assume (!run_in && !switch_in && !win_in.req);
    if (settle != 2'd3) assume (!run_in);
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
    if (first) begin
      decisions <= '0;
      k_valid   <= 1'b0;
    end else if (u_btp.u_frame.decide) begin
      if (decisions != 3'd4) decisions <= decisions + 1'b1;
      if (u_btp.u_frame.dec_k == sf_k) begin
        k_valid <= 1'b1;
        k_bank  <= u_btp.u_frame.bank_k;
      end
    end
  end

  `include "btp_switch_track.svh"

  // LAG
  // A pointer of a used carrier trails the latest decision by LAG_MAX
  // superframes at most, so the table of four still holds the bank of every
  // superframe it can move to.
`ifdef MAIN
  always_comb begin
    if (!first) assert (&lag_ok);
  end
`endif

  // INVARIANTS
`ifndef TIMER_ONLY
  // Shape of the pointers, the pipeline and the selects
  always_comb begin
    if (!first) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!entered[c]) begin
          `SHAPE_CHECK (ptr[c].superframe == '1 && ptr[c].left == '0);
          `SHAPE_CHECK (state[c] == PTR_WAIT || state[c] == PTR_ADV);
        end
        if (c >= USED) begin
          `SHAPE_CHECK (ptr[c].left == '0);
          `SHAPE_CHECK (state[c] == PTR_WAIT || state[c] == PTR_ADV);
        end
      end

      // pipeline: only used carriers, one entry each, in state PTR_BUSY
      for (int s = 1; s <= 8; s++) begin
        if (u_btp.u_fetch.valid_r[s]) begin
          `SHAPE_CHECK (u_btp.u_fetch.stage_carrier_r[s] < carrier_t'(USED));
          `SHAPE_CHECK (state[u_btp.u_fetch.stage_carrier_r[s]] == PTR_BUSY);
          for (int t = s + 1; t <= 8; t++) begin
            if (u_btp.u_fetch.valid_r[t]) begin
              `SHAPE_CHECK (u_btp.u_fetch.stage_carrier_r[t] != u_btp.u_fetch.stage_carrier_r[s]);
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
        `SHAPE_CHECK ((state[c] == PTR_BUSY) == in_pipe);
        if (state[c] == PTR_BUSY || state[c] == PTR_SLOT || ptr[c].left != '0) `SHAPE_CHECK (entered[c]);
      end

      // the picked pointer is a copy of its carrier's pointer
      if (u_btp.u_fetch.pick_valid_r && state[u_btp.u_fetch.pick_carrier_r] == PTR_ADV) begin
        `SHAPE_CHECK (u_btp.u_fetch.pick_ptr_r == ptr[u_btp.u_fetch.pick_carrier_r]);
      end

      // scan and due selection
      `SHAPE_CHECK (u_btp.u_fetch.scan_hot_r == NUM_CARRIERS'(1) << u_btp.u_fetch.scan_r);
      `SHAPE_CHECK ((u_btp.u_fetch.sel_ptr_r & (u_btp.u_fetch.sel_ptr_r - 1'b1)) == '0);
      `SHAPE_CHECK (u_btp.u_fetch.sel_valid_r == |u_btp.u_fetch.sel_ptr_r);
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (u_btp.u_fetch.sel_ptr_r[c]) `SHAPE_CHECK (c < USED && entered[c] && state[c] == PTR_ADV);
      end
    end
  end
`endif

`ifndef ADV_ONLY
  // Decisions since RUN, and the reference of superframe K
  always_comb begin
    if (!first) begin
      `TIMER_CHECK (u_btp.u_frame.run_r == running);
      `TIMER_CHECK (decisions <= 3'd4);
      if (!running) `TIMER_CHECK (decisions == 3'd0);
      if (decisions != 3'd4) `TIMER_CHECK (dec_sf == SF_W'(decisions) - 1'b1);
      if (lag_k < SF_W'(decisions)) `TIMER_CHECK (k_valid);
      if (k_valid && lag_k <= SF_W'(3)) begin
        `TIMER_CHECK (u_btp.u_frame.table_r[sf_k[SF_TAG_W-1:0]].bank == k_bank);
      end
    end
  end
`endif

`ifdef MAIN
  // Banks that the pointers and the candidate hold
  always_comb begin
    if (!first) begin
      for (int c = 0; c < USED; c++) begin
        if (entered[c] && ptr[c].superframe == sf_k) assert (k_valid && ptr[c].bank == k_bank);
      end
      if (cand.valid) begin
        assert (cand.carrier < carrier_t'(USED));
        assert (cand_lag <= SF_W'(LAG_MAX + 1) && cand_lag < SF_W'(decisions));
        if (cand.ptr.superframe == sf_k) assert (k_valid && cand.ptr.bank == k_bank);
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // PROGRESS OF THE USED POINTERS
  // ---------------------------------------------------------------------------
  // A pointer is overdue once its superframe's successor has started. From
  // then on every entry it still holds is due at once, so it leaves its
  // superframe within W clocks, a budget that falls by one every clock. The
  // budget is below the lead, so the pointer has left before the next decision.
  // Time stays below 2^47 clocks, so the 48-bit comparisons never wrap.
  always_comb begin
    assume (!u_btp.u_frame.time_r[TIME_W-1]);
  end

  // An entry opens no later than its start. At the full lead every symbol
  // period of the specification gives this, and here it restricts the plan.
  always_comb begin
    if (u_btp.u_fetch.valid_r[7]) assume (u_btp.u_fetch.t_open7 <= u_btp.u_fetch.t_start7);
  end

  // A pointer waits in PTR_ADV for its job ADV_MAX clocks at most. Task adv
  // proves it, and task prove assumes it.
`ifndef TIMER_ONLY
  always_comb begin
    for (int c = 0; c < USED; c++) begin
`ifdef ADV_ASSUMED
      if (!first && state[c] == PTR_ADV) assume (adv_stay[c] <= 4'(ADV_MAX));
`else
      if (!first && state[c] == PTR_ADV) assert (adv_stay[c] <= 4'(ADV_MAX));
`endif
    end
  end
`endif

`ifndef ADV_ONLY
  always_comb begin
    if (!first) begin
      // time base, registered settings and the start sums
      `TIMER_CHECK (u_btp.u_frame.ahead_r == now_t + 2'd2);
      `TIMER_CHECK (u_btp.u_frame.len_m1_r == ((len_in < LEAD) ? 32'(LEAD - 1) : 32'(len_in) - 1'b1));
      `TIMER_CHECK (u_btp.u_frame.delay_r == ((delay_in < LEAD) ? 33'(LEAD) : 33'(delay_in)));
      `TIMER_CHECK (u_btp.u_frame.wait_m1_r == 32'(delay_in) - 32'(LEAD + 1));
      `TIMER_CHECK (u_btp.u_frame.wait_none_r == (delay_in <= LEAD));
      `TIMER_CHECK (u_btp.u_frame.lead_len_r == ((len_in < LEAD) ? 33'(2 * LEAD) : 33'(len_in) + 33'(LEAD)));
    end
    if (!first && settle >= 2'd2) begin
      `TIMER_CHECK (u_btp.u_frame.u_strobe_start.low_r ==
              {1'b0, now_t[TIME_W/2-1:0]} + {1'b0, u_btp.u_frame.delay_r[TIME_W/2-1:0]});
      `TIMER_CHECK (u_btp.u_frame.u_strobe_start.offset_high_r == u_btp.u_frame.delay_r[32:TIME_W/2]);
      `TIMER_CHECK (u_btp.u_frame.u_lead_start.low_r == {1'b0, now_t[TIME_W/2-1:0]} + (TIME_W / 2 + 1)'(LEAD));
      `TIMER_CHECK (u_btp.u_frame.u_lead_start.offset_high_r == '0);
      `TIMER_CHECK (u_btp.u_frame.u_next_start.low_r ==
              {1'b0, now_t[TIME_W/2-1:0]} + {1'b0, u_btp.u_frame.lead_len_r[TIME_W/2-1:0]});
      `TIMER_CHECK (u_btp.u_frame.u_next_start.offset_high_r == u_btp.u_frame.lead_len_r[32:TIME_W/2]);
    end
    if (!first) begin
      `TIMER_CHECK (len_c >= LEAD && delay_c >= LEAD);
      if (!running) begin
        `TIMER_CHECK (!u_btp.u_frame.lead_r && !u_btp.u_frame.gap_r);
        `TIMER_CHECK (!u_btp.u_frame.announced_r && !u_btp.u_frame.wait_r);
      end
      if (u_btp.u_frame.lead_r) begin
        `TIMER_CHECK (u_btp.u_frame.lead_count_r >= 1 && u_btp.u_frame.lead_count_r <= LEAD - 1);
        `TIMER_CHECK (u_btp.u_frame.table_r[tag_d].known);
        `TIMER_CHECK (u_btp.u_frame.table_r[tag_d].start == now_t + u_btp.u_frame.lead_count_r);
      end
      if (decisions != 3'd0 && !u_btp.u_frame.lead_r) begin
        `TIMER_CHECK (u_btp.u_frame.table_r[tag_d].known && u_btp.u_frame.table_r[tag_d].start <= now_t);
      end
      if (decisions >= 3'd2) begin
        `TIMER_CHECK (u_btp.u_frame.table_r[tag_d-1'b1].known);
        `TIMER_CHECK (u_btp.u_frame.table_r[tag_d-1'b1].start < u_btp.u_frame.table_r[tag_d].start);
        `TIMER_CHECK (u_btp.u_frame.table_r[tag_d].start - u_btp.u_frame.table_r[tag_d-1'b1].start >= LEAD);
      end
      if (running && !ext_in) begin
        `TIMER_CHECK (!u_btp.u_frame.announced_r && !u_btp.u_frame.wait_r);
        if (decisions != 3'd0) begin
          `TIMER_CHECK (u_btp.u_frame.gap_r && u_btp.u_frame.gap_count_r <= len_c - 1);
          `TIMER_CHECK (u_btp.u_frame.table_r[tag_d+1'b1].known);
          `TIMER_CHECK (u_btp.u_frame.table_r[tag_d+1'b1].start == now_t + u_btp.u_frame.gap_count_r + LEAD);
          if (u_btp.u_frame.lead_r) begin
            `TIMER_CHECK (u_btp.u_frame.gap_count_r == u_btp.u_frame.lead_count_r + len_c - LEAD);
          end
        end
      end
      if (running && ext_in) begin
        `TIMER_CHECK (!u_btp.u_frame.gap_r);
        if (u_btp.u_frame.lead_r) `TIMER_CHECK (u_btp.u_frame.announced_r && !u_btp.u_frame.wait_r);
        if (u_btp.u_frame.announced_r && !u_btp.u_frame.lead_r) `TIMER_CHECK (u_btp.u_frame.wait_r);
        if (u_btp.u_frame.wait_r) begin
          `TIMER_CHECK (u_btp.u_frame.announced_r);
          `TIMER_CHECK (u_btp.u_frame.wait_count_r <= delay_c - LEAD - 1);
          `TIMER_CHECK (u_btp.u_frame.table_r[tag_d+1'b1].known);
          `TIMER_CHECK (u_btp.u_frame.table_r[tag_d+1'b1].start == now_t + u_btp.u_frame.wait_count_r + LEAD);
        end else begin
          `TIMER_CHECK (!u_btp.u_frame.table_r[tag_d+1'b1].known);
        end
      end
    end
  end
`endif

`ifndef TIMER_ONLY
  // Pipeline stages, slot times and entry counts of the used carriers
  always_comb begin
    if (!first) begin
      for (int s = 1; s <= 8; s++) begin
        if (u_btp.u_fetch.valid_r[s]) begin
          `SHAPE_CHECK (u_btp.u_fetch.stage_hot_r[s] == NUM_CARRIERS'(1) << u_btp.u_fetch.stage_carrier_r[s]);
          `SHAPE_CHECK (u_btp.u_fetch.stage_tag_r[s] ==
                  ptr[u_btp.u_fetch.stage_carrier_r[s]].superframe[SF_TAG_W-1:0]);
        end
      end
      if (u_btp.u_fetch.valid_r[8]) begin
        `SHAPE_CHECK (u_btp.u_fetch.t_start8_r == u_btp.u_fetch.start_r[u_btp.u_fetch.stage_carrier_r[8]]);
        `SHAPE_CHECK (u_btp.u_fetch.open_r[u_btp.u_fetch.stage_carrier_r[8]] <=
                u_btp.u_fetch.start_r[u_btp.u_fetch.stage_carrier_r[8]]);
      end

      for (int c = 0; c < USED; c++) begin
        `SHAPE_CHECK (ptr[c].left <= 11'(COUNT_MAX - 1));
        if (state[c] == PTR_SLOT) `SHAPE_CHECK (u_btp.u_fetch.open_r[c] <= u_btp.u_fetch.start_r[c]);
      end
    end
  end
`endif

`ifdef MAIN
  // Lag, slot checks and progress of the used pointers
  always_comb begin
    if (!first) begin
      for (int c = 0; c < USED; c++) begin
        logic [SF_TAG_W-1:0] next_tag;
        sf_info_t next_sf;
        logic [3:0] scan_dist;
        logic overdue;
        next_tag = ptr[c].superframe[SF_TAG_W-1:0] + 1'b1;
        next_sf = u_btp.u_frame.table_r[next_tag];
        scan_dist = 4'(c) - u_btp.u_fetch.scan_r;
        overdue = entered[c] && lag[c] != '0 && now_t + 1'b1 >= next_sf.start;

        if (state[c] == PTR_SLOT && next_sf.known &&
            !time_before(u_btp.u_fetch.start_r[c], next_sf.start)) begin
          assert (now_t + scan_dist + SCAN_MARGIN < next_sf.start);
        end
        if (entered[c] && state[c] == PTR_WAIT) assert (lag[c] == '0);
        if (!entered[c] && decisions == 3'd0) assert (state[c] == PTR_WAIT);
        if (!entered[c] && decisions != 3'd0) begin
          assert (state[c] == PTR_ADV && decisions == 3'd1 && u_btp.u_frame.lead_r);
          assert (adv_stay[c] + u_btp.u_frame.lead_count_r == LEAD - 1);
        end
        if (entered[c] && lag[c] != '0) assert (next_sf.known);
        if (entered[c] && lag[c] == SF_W'(2)) assert (u_btp.u_frame.lead_r);
        if (due_lost[c]) assert (state[c] != PTR_SLOT || u_btp.u_fetch.due_hot[c]);
        if (overdue) begin
          int unsigned stage;
          stage = 0;
          for (int s = 1; s <= 8; s++) begin
            if (u_btp.u_fetch.valid_r[s] && u_btp.u_fetch.stage_carrier_r[s] == carrier_t'(c)) stage = s;
          end
          assert (now_t + 1'b1 - next_sf.start + budget(state[c], ptr[c].left != '0, stage, adv_stay[c],
                                                        due_lost[c]) <= BUDGET);
        end
      end
    end
  end
`endif

  // PROPERTY
  // Every ticket carries the bank decided for its superframe.
`ifdef MAIN
  always_comb begin
    if (!first && ticket.valid && ticket.superframe == sf_k) begin
      assert (k_valid && ticket.bank == k_bank);
    end
  end
`endif

  // REACHABILITY
  always_comb begin
    if (!first) begin
      cover (ticket.valid && !ext_in && ticket.bank && ticket.carrier == 4'd1);
      cover (ticket.valid && ext_in && ticket.bank && ticket.carrier == 4'd1);
      cover (ticket.valid && ext_in && !ticket.bank && ticket.carrier == 4'd0);
    end
  end

endmodule
