// Random stimulus for the ticket bank harness, with its properties as concurrent assertions.
module btp_switch_sim;
  import sd_pkg::*;
  import sd_btp_pkg::*;

  localparam int unsigned CLOCKS = 200_000;

  // SIZES
  // As in the proof: lead of 64 clocks, carriers 0 and 1 enabled with at most
  // two entries per superframe.
  localparam int unsigned LEAD = 64;
  localparam int unsigned USED = 2;
  localparam int unsigned COUNT_MAX = 2;
  localparam int unsigned LAG_MAX = 2;
  localparam int unsigned ADV_MAX = 12;
  localparam int unsigned BUDGET = LEAD - 2;
  localparam int unsigned SCAN_MARGIN = LEAD - 17;

  // The proof holds one free superframe K for the run. Here every superframe
  // is a K: slot k follows the superframes equal to k modulo K_SLOTS and moves
  // on by K_SLOTS once the decisions are K_SLOTS / 2 past its K, long after the
  // last pointer, candidate or ticket of that superframe has gone.
  localparam int unsigned K_SLOTS = 16;

  // Plan entries of carrier c lie at REGION * c and up
  localparam int unsigned REGION = 16;
  localparam logic [START_W-1:0] START_MIN = START_W'(APERTURE_W'('1) + FILL_SYMBOLS);

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // RESET IN THE FIRST CLOCK
  logic first = 1'b1;
  logic rst_n;
  always_ff @(posedge clk) first <= 1'b0;
  assign rst_n = !first;

  // STIMULUS SIGNALS
  logic run_in = 1'b0;
  logic ext_in = 1'b0;
  logic [7:0] len_in = '0;
  logic [7:0] delay_in = '0;
  logic strobe_in = 1'b0;
  logic switch_in = 1'b0;
  win_req_t win_in = '0;
  uw_entry_t [UW_ENTRIES-1:0] uw_in = '0;
  det_note_t [NUM_LANES-1:0] note_in = '0;
  burst_end_t [NUM_LANES-1:0] end_in = '0;
  logic [NUM_CARRIERS-1:0] busy_in = '0;

  // DUT
  `include "btp_switch_dut.svh"

  // ENVIRONMENT
  logic run_q = 1'b0;
  logic running = 1'b0;
  logic ack_q = 1'b0;
  win_req_t win_q = '0;
  logic ext_q = 1'b0;
  logic [7:0] len_q = '0;
  logic [7:0] delay_q = '0;
  logic [1:0] settle = '0;

  always_ff @(posedge clk) begin
    run_q   <= run_in;
    win_q   <= win_in;
    ack_q   <= win_rsp.ack;
    ext_q   <= ext_in;
    len_q   <= len_in;
    delay_q <= delay_in;
    running <= !first && (running || run_in);
    settle  <= first ? 2'd0 : settle + 2'(settle != 2'd3);
  end

  // The assumptions of the proof, checked here on the stimulus
  assume property (@(posedge clk) first |-> !run_in && !switch_in && !win_in.req);
  assume property (@(posedge clk) settle != 2'd3 |-> !run_in);
  assume property (@(posedge clk) running |-> run_in);
  assume property (@(posedge clk)
      !first |-> ext_in == ext_q && len_in == len_q && delay_in == delay_q);
  assume property (@(posedge clk) !first && win_q.req && !ack_q |-> win_in == win_q);
  assume property (@(posedge clk) !first && ack_q |-> !win_in.req);
  assume property (@(posedge clk) !u_btp.u_frame.time_r[TIME_W-1]);
  assume property (@(posedge clk)
      u_btp.u_fetch.valid_r[7] |-> u_btp.u_fetch.t_open7 <= u_btp.u_fetch.t_start7);

  for (genvar b = 0; b < 2; b++) begin : g_plan_bank
    for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_plan_carrier
      if (c >= USED) begin : g_unused
        assume property (@(posedge clk) !u_btp.u_bank.enable_r[b][c]);
      end else begin : g_used
        assume property (@(posedge clk) u_btp.u_bank.seg_r[b][c].count <= 11'(COUNT_MAX));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  logic [2:0] decisions = '0;
  logic [SF_W-1:0] dec_sf;

  assign dec_sf = u_btp.u_frame.dec_sf_r;

  always_ff @(posedge clk) begin
    if (first) begin
      decisions <= '0;
    end else if (u_btp.u_frame.decide && decisions != 3'd4) begin
      decisions <= decisions + 1'b1;
    end
  end

  `include "btp_switch_track.svh"

  // LAG
  assert property (@(posedge clk) disable iff (first) &lag_ok);

  // ---------------------------------------------------------------------------
  // SUPERFRAMES K
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < K_SLOTS; k++) begin : g_k
    logic [SF_W-1:0] sf_k = SF_W'(k);
    logic k_valid = 1'b0;
    logic k_bank = 1'b0;
    logic [SF_W-1:0] lag_k;

    assign lag_k = dec_sf - sf_k;

    always_ff @(posedge clk) begin
      if (first) begin
        k_valid <= 1'b0;
      end else if (u_btp.u_frame.decide) begin
        if (u_btp.u_frame.dec_k == sf_k) begin
          k_valid <= 1'b1;
          k_bank  <= u_btp.u_frame.bank_k;
        end else if (u_btp.u_frame.dec_k == sf_k + SF_W'(K_SLOTS / 2)) begin
          sf_k <= sf_k + SF_W'(K_SLOTS);
          k_valid <= 1'b0;
        end
      end
    end

    // decided bank of K in the table
    assert property (@(posedge clk) disable iff (first) lag_k < SF_W'(decisions) |-> k_valid);
    assert property (@(posedge clk) disable iff (first)
        k_valid && lag_k <= SF_W'(3) |-> u_btp.u_frame.table_r[sf_k[SF_TAG_W-1:0]].bank == k_bank);

    // banks that the pointers and the candidate hold
    for (genvar c = 0; c < USED; c++) begin : g_ptr
      assert property (@(posedge clk) disable iff (first)
          entered[c] && ptr[c].superframe == sf_k |-> k_valid && ptr[c].bank == k_bank);
    end
    assert property (@(posedge clk) disable iff (first)
        cand.valid && cand.ptr.superframe == sf_k |-> k_valid && cand.ptr.bank == k_bank);

    // PROPERTY
    // Every ticket carries the bank decided for its superframe.
    assert property (@(posedge clk) disable iff (first)
        ticket.valid && ticket.superframe == sf_k |-> k_valid && ticket.bank == k_bank);
  end

  // ---------------------------------------------------------------------------
  // SHAPE OF THE POINTERS, THE PIPELINE AND THE SELECTS
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_shape
    assert property (@(posedge clk) disable iff (first)
        !entered[c] |-> ptr[c].superframe == '1 && ptr[c].left == '0);
    assert property (@(posedge clk) disable iff (first)
        !entered[c] |-> state[c] == PTR_WAIT || state[c] == PTR_ADV);
    if (c >= USED) begin : g_unused
      assert property (@(posedge clk) disable iff (first) ptr[c].left == '0);
      assert property (@(posedge clk) disable iff (first) state[c] == PTR_WAIT || state[c] == PTR_ADV);
    end
    assert property (@(posedge clk) disable iff (first)
        u_btp.u_fetch.sel_ptr_r[c] |-> c < USED && entered[c] && state[c] == PTR_ADV);
  end

  for (genvar s = 1; s <= 8; s++) begin : g_stage
    assert property (@(posedge clk) disable iff (first)
        u_btp.u_fetch.valid_r[s] |-> u_btp.u_fetch.stage_carrier_r[s] < carrier_t'(USED));
    assert property (@(posedge clk) disable iff (first)
        u_btp.u_fetch.valid_r[s] |-> state[u_btp.u_fetch.stage_carrier_r[s]] == PTR_BUSY);
    for (genvar t = s + 1; t <= 8; t++) begin : g_other
      assert property (@(posedge clk) disable iff (first)
          u_btp.u_fetch.valid_r[s] && u_btp.u_fetch.valid_r[t] |->
          u_btp.u_fetch.stage_carrier_r[t] != u_btp.u_fetch.stage_carrier_r[s]);
    end
    assert property (@(posedge clk) disable iff (first)
        u_btp.u_fetch.valid_r[s] |->
        u_btp.u_fetch.stage_hot_r[s] == NUM_CARRIERS'(1) << u_btp.u_fetch.stage_carrier_r[s]);
    assert property (@(posedge clk) disable iff (first)
        u_btp.u_fetch.valid_r[s] |-> u_btp.u_fetch.stage_tag_r[s] ==
        ptr[u_btp.u_fetch.stage_carrier_r[s]].superframe[SF_TAG_W-1:0]);
  end

  for (genvar c = 0; c < USED; c++) begin : g_used_shape
    logic in_pipe;

    always_comb begin
      in_pipe = 1'b0;
      for (int s = 1; s <= 8; s++) begin
        in_pipe = in_pipe || (u_btp.u_fetch.valid_r[s] && u_btp.u_fetch.stage_carrier_r[s] == carrier_t'(c));
      end
    end

    assert property (@(posedge clk) disable iff (first) (state[c] == PTR_BUSY) == in_pipe);
    assert property (@(posedge clk) disable iff (first)
        state[c] == PTR_BUSY || state[c] == PTR_SLOT || ptr[c].left != '0 |-> entered[c]);
    assert property (@(posedge clk) disable iff (first) ptr[c].left <= 11'(COUNT_MAX - 1));
    assert property (@(posedge clk) disable iff (first)
        state[c] == PTR_SLOT |-> u_btp.u_fetch.open_r[c] <= u_btp.u_fetch.start_r[c]);
  end

  // the picked pointer is a copy of its carrier's pointer
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_fetch.pick_valid_r && state[u_btp.u_fetch.pick_carrier_r] == PTR_ADV |->
      u_btp.u_fetch.pick_ptr_r == ptr[u_btp.u_fetch.pick_carrier_r]);

  // scan and due selection
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_fetch.scan_hot_r == NUM_CARRIERS'(1) << u_btp.u_fetch.scan_r);
  assert property (@(posedge clk) disable iff (first)
      (u_btp.u_fetch.sel_ptr_r & (u_btp.u_fetch.sel_ptr_r - 1'b1)) == '0);
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_fetch.sel_valid_r == |u_btp.u_fetch.sel_ptr_r);

  // stage 8 and its slot times
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_fetch.valid_r[8] |->
      u_btp.u_fetch.t_start8_r == u_btp.u_fetch.start_r[u_btp.u_fetch.stage_carrier_r[8]]);
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_fetch.valid_r[8] |-> u_btp.u_fetch.open_r[u_btp.u_fetch.stage_carrier_r[8]] <=
      u_btp.u_fetch.start_r[u_btp.u_fetch.stage_carrier_r[8]]);

  // ---------------------------------------------------------------------------
  // SUPERFRAME TIMER
  // ---------------------------------------------------------------------------
  sf_info_t sf_dec;
  sf_info_t sf_prev;
  sf_info_t sf_next;

  assign sf_dec  = u_btp.u_frame.table_r[tag_d];
  assign sf_prev = u_btp.u_frame.table_r[tag_d-1'b1];
  assign sf_next = u_btp.u_frame.table_r[tag_d+1'b1];

  // decisions since RUN
  assert property (@(posedge clk) disable iff (first) u_btp.u_frame.run_r == running);
  assert property (@(posedge clk) disable iff (first) decisions <= 3'd4);
  assert property (@(posedge clk) disable iff (first) !running |-> decisions == 3'd0);
  assert property (@(posedge clk) disable iff (first)
      decisions != 3'd4 |-> dec_sf == SF_W'(decisions) - 1'b1);

  // time base, registered settings and the start sums
  assert property (@(posedge clk) disable iff (first) u_btp.u_frame.ahead_r == now_t + 2'd2);
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_frame.len_m1_r == ((len_in < LEAD) ? 32'(LEAD - 1) : 32'(len_in) - 1'b1));
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_frame.delay_r == ((delay_in < LEAD) ? 33'(LEAD) : 33'(delay_in)));
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_frame.wait_m1_r == 32'(delay_in) - 32'(LEAD + 1));
  assert property (@(posedge clk) disable iff (first) u_btp.u_frame.wait_none_r == (delay_in <= LEAD));
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_frame.lead_len_r == ((len_in < LEAD) ? 33'(2 * LEAD) : 33'(len_in) + 33'(LEAD)));

  assert property (@(posedge clk) disable iff (first)
      settle >= 2'd2 |-> u_btp.u_frame.u_strobe_start.low_r ==
      {1'b0, now_t[TIME_W/2-1:0]} + {1'b0, u_btp.u_frame.delay_r[TIME_W/2-1:0]});
  assert property (@(posedge clk) disable iff (first)
      settle >= 2'd2 |-> u_btp.u_frame.u_strobe_start.offset_high_r == u_btp.u_frame.delay_r[32:TIME_W/2]);
  assert property (@(posedge clk) disable iff (first)
      settle >= 2'd2 |->
      u_btp.u_frame.u_lead_start.low_r == {1'b0, now_t[TIME_W/2-1:0]} + (TIME_W / 2 + 1)'(LEAD));
  assert property (@(posedge clk) disable iff (first)
      settle >= 2'd2 |-> u_btp.u_frame.u_lead_start.offset_high_r == '0);
  assert property (@(posedge clk) disable iff (first)
      settle >= 2'd2 |-> u_btp.u_frame.u_next_start.low_r ==
      {1'b0, now_t[TIME_W/2-1:0]} + {1'b0, u_btp.u_frame.lead_len_r[TIME_W/2-1:0]});
  assert property (@(posedge clk) disable iff (first)
      settle >= 2'd2 |-> u_btp.u_frame.u_next_start.offset_high_r == u_btp.u_frame.lead_len_r[32:TIME_W/2]);

  // lead, gap and wait
  assert property (@(posedge clk) disable iff (first) len_c >= LEAD && delay_c >= LEAD);
  assert property (@(posedge clk) disable iff (first)
      !running |-> !u_btp.u_frame.lead_r && !u_btp.u_frame.gap_r);
  assert property (@(posedge clk) disable iff (first)
      !running |-> !u_btp.u_frame.announced_r && !u_btp.u_frame.wait_r);
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_frame.lead_r |-> u_btp.u_frame.lead_count_r >= 1 && u_btp.u_frame.lead_count_r <= LEAD - 1);
  assert property (@(posedge clk) disable iff (first) u_btp.u_frame.lead_r |-> sf_dec.known);
  assert property (@(posedge clk) disable iff (first)
      u_btp.u_frame.lead_r |-> sf_dec.start == now_t + u_btp.u_frame.lead_count_r);
  assert property (@(posedge clk) disable iff (first)
      decisions != 3'd0 && !u_btp.u_frame.lead_r |-> sf_dec.known && sf_dec.start <= now_t);
  assert property (@(posedge clk) disable iff (first) decisions >= 3'd2 |-> sf_prev.known);
  assert property (@(posedge clk) disable iff (first) decisions >= 3'd2 |-> sf_prev.start < sf_dec.start);
  assert property (@(posedge clk) disable iff (first)
      decisions >= 3'd2 |-> sf_dec.start - sf_prev.start >= LEAD);

  // internal mode
  assert property (@(posedge clk) disable iff (first)
      running && !ext_in |-> !u_btp.u_frame.announced_r && !u_btp.u_frame.wait_r);
  assert property (@(posedge clk) disable iff (first)
      running && !ext_in && decisions != 3'd0 |->
      u_btp.u_frame.gap_r && u_btp.u_frame.gap_count_r <= len_c - 1);
  assert property (@(posedge clk) disable iff (first)
      running && !ext_in && decisions != 3'd0 |-> sf_next.known);
  assert property (@(posedge clk) disable iff (first)
      running && !ext_in && decisions != 3'd0 |->
      sf_next.start == now_t + u_btp.u_frame.gap_count_r + LEAD);
  assert property (@(posedge clk) disable iff (first)
      running && !ext_in && decisions != 3'd0 && u_btp.u_frame.lead_r |->
      u_btp.u_frame.gap_count_r == u_btp.u_frame.lead_count_r + len_c - LEAD);

  // external mode
  assert property (@(posedge clk) disable iff (first) running && ext_in |-> !u_btp.u_frame.gap_r);
  assert property (@(posedge clk) disable iff (first)
      running && ext_in && u_btp.u_frame.lead_r |-> u_btp.u_frame.announced_r && !u_btp.u_frame.wait_r);
  assert property (@(posedge clk) disable iff (first)
      running && ext_in && u_btp.u_frame.announced_r && !u_btp.u_frame.lead_r |-> u_btp.u_frame.wait_r);
  assert property (@(posedge clk) disable iff (first)
      running && ext_in && u_btp.u_frame.wait_r |-> u_btp.u_frame.announced_r);
  assert property (@(posedge clk) disable iff (first)
      running && ext_in && u_btp.u_frame.wait_r |-> u_btp.u_frame.wait_count_r <= delay_c - LEAD - 1);
  assert property (@(posedge clk) disable iff (first)
      running && ext_in && u_btp.u_frame.wait_r |-> sf_next.known);
  assert property (@(posedge clk) disable iff (first)
      running && ext_in && u_btp.u_frame.wait_r |->
      sf_next.start == now_t + u_btp.u_frame.wait_count_r + LEAD);
  assert property (@(posedge clk) disable iff (first)
      running && ext_in && !u_btp.u_frame.wait_r |-> !sf_next.known);

  // ---------------------------------------------------------------------------
  // PROGRESS OF THE USED POINTERS
  // ---------------------------------------------------------------------------
  // cand lies within the table
  assert property (@(posedge clk) disable iff (first) cand.valid |-> cand.carrier < carrier_t'(USED));
  assert property (@(posedge clk) disable iff (first)
      cand.valid |-> cand_lag <= SF_W'(LAG_MAX + 1) && cand_lag < SF_W'(decisions));

  for (genvar c = 0; c < USED; c++) begin : g_progress
    logic [SF_TAG_W-1:0] next_tag;
    sf_info_t next_sf;
    logic [3:0] scan_dist;
    logic overdue;
    logic slot_beyond;
    int unsigned stage;
    int unsigned left_budget;

    always_comb begin
      next_tag = ptr[c].superframe[SF_TAG_W-1:0] + 1'b1;
      next_sf = u_btp.u_frame.table_r[next_tag];
      scan_dist = 4'(c) - u_btp.u_fetch.scan_r;
      overdue = entered[c] && lag[c] != '0 && now_t + 1'b1 >= next_sf.start;
      slot_beyond = state[c] == PTR_SLOT && next_sf.known &&
          !time_before(u_btp.u_fetch.start_r[c], next_sf.start);
      stage = 0;
      for (int s = 1; s <= 8; s++) begin
        if (u_btp.u_fetch.valid_r[s] && u_btp.u_fetch.stage_carrier_r[s] == carrier_t'(c)) begin
          stage = s;
        end
      end
      left_budget = budget(state[c], ptr[c].left != '0, stage, 32'(adv_stay[c]), due_lost[c]);
    end

    // wait for the job
    assert property (@(posedge clk) disable iff (first) state[c] == PTR_ADV |-> adv_stay[c] <= 4'(ADV_MAX));

    // slots beyond their superframe are within the scan's reach
    assert property (@(posedge clk) disable iff (first)
        slot_beyond |-> now_t + scan_dist + SCAN_MARGIN < next_sf.start);

    assert property (@(posedge clk) disable iff (first) entered[c] && state[c] == PTR_WAIT |-> lag[c] == '0);
    assert property (@(posedge clk) disable iff (first)
        !entered[c] && decisions == 3'd0 |-> state[c] == PTR_WAIT);
    assert property (@(posedge clk) disable iff (first)
        !entered[c] && decisions != 3'd0 |->
        state[c] == PTR_ADV && decisions == 3'd1 && u_btp.u_frame.lead_r);
    assert property (@(posedge clk) disable iff (first)
        !entered[c] && decisions != 3'd0 |-> adv_stay[c] + u_btp.u_frame.lead_count_r == LEAD - 1);
    assert property (@(posedge clk) disable iff (first) entered[c] && lag[c] != '0 |-> next_sf.known);
    assert property (@(posedge clk) disable iff (first)
        entered[c] && lag[c] == SF_W'(2) |-> u_btp.u_frame.lead_r);
    assert property (@(posedge clk) disable iff (first)
        due_lost[c] |-> state[c] != PTR_SLOT || u_btp.u_fetch.due_hot[c]);
    assert property (@(posedge clk) disable iff (first)
        overdue |-> now_t + 1'b1 - next_sf.start + left_budget <= BUDGET);
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Window operations wait in a queue. An entry without req asks for a plan
  // switch instead.
  win_req_t ops[$];
  win_req_t op;
  logic acked = 1'b0;
  int unsigned hold = 0;
  int unsigned seed;

  // openings of a carrier without their note, and detected bursts without their end
  int unsigned unnoted[NUM_CARRIERS];
  int unsigned unended[NUM_CARRIERS];

  // results
  int unsigned switches = 0;
  int unsigned superframes = 0;
  int unsigned refused = 0;
  int unsigned tickets[2][USED];
  int unsigned dropped = 0;
  int unsigned beyond = 0;  // entries found beyond their superframe
  int unsigned overdue = 0;  // clocks with an overdue used pointer
  int unsigned lag_max = 0;
  int unsigned stay_max = 0;

  function automatic win_req_t write_op(input logic [APB_ADDR_W-1:2] addr, input logic [31:0] data);
    return '{req: 1'b1, write: 1'b1, addr: addr, wdata: data};
  endfunction

  function automatic logic [APB_ADDR_W-1:2] cfg_addr(input carrier_t carrier,
                                                     input logic [2:0] word);
    return {7'h04, carrier, word};
  endfunction

  function automatic logic [APB_ADDR_W-1:2] seg_addr(input carrier_t carrier);
    return {10'h030, carrier};
  endfunction

  function automatic logic [APB_ADDR_W-1:2] plan_addr(input logic [ENTRY_W-1:0] entry,
                                                      input logic high);
    return {3'b001, entry, high};
  endfunction

  // An entry starts at least 51 symbols into its superframe, so it opens
  // after the superframe's start whatever the other half of the entry holds.
  function automatic win_req_t entry_op(input int unsigned carrier, input int unsigned index,
                                        input logic high);
    logic [ENTRY_W-1:0] entry;
    stored_entry_t value;
    entry = ENTRY_W'(REGION * carrier + index);
    value.carrier = ($urandom % 8 == 0) ? carrier_t'($urandom) : carrier_t'(carrier);
    value.start = START_MIN + START_W'(40 * index + $urandom % 40);
    value.length_m1 = ($urandom % 8 == 0) ? LEN_M1_W'($urandom) : LEN_M1_W'(63 + $urandom % 64);
    value.modulation = ($urandom % 16 == 0) ? MOD_RSVD : mod_t'($urandom % 3);
    value.uw_index = UW_IDX_W'($urandom);
    value.aperture = ($urandom % 8 == 0) ? APERTURE_W'($urandom) : APERTURE_W'($urandom % (APERTURE_MAX + 1));
    if (high) return write_op(plan_addr(entry, 1'b1), 32'(value[STORED_W-1:32]));
    return write_op(plan_addr(entry, 1'b0), value[31:0]);
  endfunction

  // Carriers 2 to 15 stay disabled, and carriers 0 and 1 hold at most two
  // entries per superframe inside their own region.
  function automatic win_req_t seg_op(input int unsigned carrier);
    segment_t seg;
    seg = segment_t'($urandom);
    if (carrier < USED) begin
      seg.count = 11'($urandom % (COUNT_MAX + 1));
      seg.first = ENTRY_W'(REGION * carrier + $urandom % (REGION - 1));
    end
    return write_op(seg_addr(carrier_t'(carrier)), 32'(seg));
  endfunction

  // Symbol periods are 1/32 to one clock, so that entries fall anywhere in
  // superframes of 64 to 255 clocks and beyond them.
  function automatic win_req_t cfg_op(input int unsigned carrier, input logic [2:0] word);
    logic [31:0] data;
    data = $urandom;
    if (word == 3'd0) data[0] = carrier < USED && $urandom % 4 != 0;
    if (word == 3'd2) begin
      data = ($urandom % 2 == 0) ? 32'h0800 + $urandom % 32'h3800 : 32'h4000 + $urandom % 32'hc000;
    end
    return write_op(cfg_addr(carrier_t'(carrier), word), data);
  endfunction

  function automatic win_req_t random_op();
    int unsigned carrier;
    int unsigned pick;
    carrier = ($urandom % 4 == 0) ? $urandom % NUM_CARRIERS : $urandom % USED;
    pick = $urandom % 16;
    if (pick < 6) return entry_op(carrier % USED, $urandom % REGION, 1'($urandom));
    if (pick < 10) return seg_op(carrier);
    if (pick < 13) return cfg_op(carrier, 3'($urandom % 8));
    return '{req: 1'b1, write: 1'b0, addr: (APB_ADDR_W - 2)'($urandom), wdata: $urandom};
  endfunction

  // the whole plan of both banks, with an idle switch between them
  task automatic fill_plan();
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < USED; c++) begin
        for (int i = 0; i < REGION; i++) begin
          ops.push_back(entry_op(c, i, 1'b0));
          ops.push_back(entry_op(c, i, 1'b1));
        end
        for (int w = 0; w <= 5; w++) ops.push_back(cfg_op(c, 3'(w)));
        ops.push_back(seg_op(c));
      end
      if (b == 0) ops.push_back('0);
    end
  endtask

  always_ff @(posedge clk) begin
    if (!first && switched && running) switches++;
    if (!first && u_btp.u_frame.decide) superframes++;
    if (!first && win_rsp.ack && win_rsp.err) refused++;
    if (!first && running) begin
      if (u_btp.u_fetch.valid_r[8] && u_btp.u_fetch.beyond8) beyond++;
      if (u_btp.u_fetch.scan_beyond) beyond++;
      if (g_progress[0].overdue || g_progress[1].overdue) overdue++;
      for (int c = 0; c < USED; c++) begin
        if (entered[c] && lag[c] > SF_W'(lag_max)) lag_max = int'(lag[c]);
        if (adv_stay[c] > 4'(stay_max)) stay_max = int'(adv_stay[c]);
      end
    end
    if (!first && ticket.valid) begin
      if (ticket.dropped) dropped++;
      if (ticket.carrier < USED) tickets[ticket.bank][1'(ticket.carrier)]++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      unnoted[c] = 0;
      unended[c] = 0;
    end
    foreach (tickets[b, c]) tickets[b][c] = 0;

    // settings of the run: across eight seeds each mode meets SF_LEN and
    // SF_DELAY below, at and above the lead and free
    ext_in = 1'(seed);
    case ((seed >> 1) % 4)
      0: begin
        len_in   = 8'($urandom % LEAD);
        delay_in = 8'($urandom % LEAD);
      end
      1: begin
        len_in   = 8'(LEAD);
        delay_in = 8'(LEAD);
      end
      2: begin
        len_in   = 8'(LEAD + 1 + $urandom % (255 - LEAD));
        delay_in = 8'(LEAD + 1 + $urandom % (255 - LEAD));
      end
      default: begin
        len_in   = 8'($urandom);
        delay_in = 8'($urandom);
      end
    endcase
    for (int u = 0; u < UW_ENTRIES; u++) begin
      uw_in[u] = uw_entry_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
    end
    fill_plan();

    // inputs change just after a rising edge and hold for the clock
    for (int unsigned t = 0; t < CLOCKS; t++) begin
      @(posedge clk);
      #1;
      if (t > 3 && ops.size() == 0 && hold == 0 && ($urandom % 64) == 0) run_in = 1'b1;
      strobe_in = ext_in && run_in && ($urandom % 48) == 0;
      switch_in = 1'b0;
      busy_in   = NUM_CARRIERS'($urandom) & NUM_CARRIERS'($urandom) & NUM_CARRIERS'($urandom);
      if (($urandom % 4096) == 0) uw_in[$urandom%UW_ENTRIES].length = uw_len_t'($urandom);

      // window and switch requests
      if (hold != 0) hold--;
      if (acked) begin
        win_in.req = 1'b0;
      end else if (!win_in.req && t > 0 && hold == 0) begin
        if (ops.size() == 0 && run_in && ($urandom % 4) == 0) ops.push_back(random_op());
        if (ops.size() == 0 && run_in && ($urandom % 512) == 0) ops.push_back('0);
        if (ops.size() != 0) begin
          op = ops.pop_front();
          if (op.req) begin
            win_in = op;
          end else begin
            switch_in = 1'b1;
            hold = 4;
          end
        end
      end

      // notes and burst ends of carriers 0 and 1
      note_in = '0;
      end_in  = '0;
      for (int c = 0; c < USED; c++) begin
        if (!note_in[0].valid && unnoted[c] != 0 && ($urandom % 4) == 0) begin
          note_in[0].valid = 1'b1;
          note_in[0].carrier = carrier_t'(c);
          note_in[0].detected = 1'($urandom);
          unnoted[c]--;
          if (note_in[0].detected) unended[c]++;
        end
        if (!end_in[0].valid && unended[c] != 0 && ($urandom % 8) == 0) begin
          end_in[0].valid   = 1'b1;
          end_in[0].carrier = carrier_t'(c);
          unended[c]--;
        end
      end

      // openings of this clock
      #1;
      acked = win_rsp.ack;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (open_req[lane].valid) unnoted[open_req[lane].desc.carrier]++;
      end
    end

    $display("btp_switch_sim: seed %0d ext %0d len %0d delay %0d, %0d superframes, %0d switches",
             seed, ext_in, len_in, delay_in, superframes, switches);
    $display("btp_switch_sim: %0d beyond, %0d clocks overdue, lag up to %0d, PTR_ADV up to %0d",
             beyond, overdue, lag_max, stay_max);
    $display("btp_switch_sim: tickets %0d %0d (bank 0), %0d %0d (bank 1), %0d dropped, %0d refused",
             tickets[0][0], tickets[0][1], tickets[1][0], tickets[1][1], dropped, refused);
    if (superframes < 200) $fatal(1, "btp_switch_sim: fewer than 200 superframes");
    if (switches == 0) $fatal(1, "btp_switch_sim: no switch while running");
    foreach (tickets[b, c]) begin
      if (tickets[b][c] == 0)
        $fatal(1, "btp_switch_sim: no ticket of carrier %0d in bank %0d", c, b);
    end
    $display("btp_switch_sim: PASS");
    $finish;
  end

endmodule
