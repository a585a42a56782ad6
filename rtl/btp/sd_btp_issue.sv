// Tickets, fates, opening requests, and the feed and active bits of every carrier.
module sd_btp_issue
  import sd_pkg::*;
  import sd_btp_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_run,
    input  logic       [        AGE_W-1:0] i_time_top,    // time base, top bits
    input  cand_t                          i_cand,
    input  logic       [ NUM_CARRIERS-1:0] i_seq_busy,
    input  det_note_t  [    NUM_LANES-1:0] i_note,
    input  burst_end_t [    NUM_LANES-1:0] i_end,
    output ticket_t                        o_ticket,
    output open_req_t  [    NUM_LANES-1:0] o_open,
    output logic       [ NUM_CARRIERS-1:0] o_feed,
    output logic       [ NUM_CARRIERS-1:0] o_active,
    output logic                           o_busy,
    output time_t      [PLAN_CARRIERS-1:0] o_last_end,
    output logic       [PLAN_CARRIERS-1:0] o_last_valid,
    output chain_cfg_t [PLAN_CARRIERS-1:0] o_chain
);

  localparam int unsigned FIFO_W = $clog2(UNNOTED_DEPTH);
  localparam int unsigned UNNOTED_W = FIFO_W + 1;

  // ---------------------------------------------------------------------------
  // PER-CARRIER STATE
  // ---------------------------------------------------------------------------
  seq_t [PLAN_CARRIERS-1:0] seq_r;
  time_t [PLAN_CARRIERS-1:0] last_end_r;
  logic [PLAN_CARRIERS-1:0] last_valid_r;  // last_end_r less than 2^46 clocks old
  chain_cfg_t [PLAN_CARRIERS-1:0] chain_r;
  logic [PLAN_CARRIERS-1:0] active_r;
  logic [PLAN_CARRIERS-1:0][LANE_COUNT_W-1:0] lane_count_r;
  logic [PLAN_CARRIERS-1:0][UNNOTED_W-1:0] unnoted_r;
  logic [PLAN_CARRIERS-1:0][FIFO_W-1:0] fifo_rd_r;
  logic [PLAN_CARRIERS-1:0][FIFO_W-1:0] fifo_wr_r;
  logic [PLAN_CARRIERS-1:0][UNNOTED_DEPTH-1:0][NEED_W-1:0] lowered_r;
  logic [PLAN_CARRIERS-1:0][NEED_W-1:0] need_left_r;  // latest opened burst
  logic [PLAN_CARRIERS-1:0][NEED_W-1:0] noted_left_r;  // detected bursts

  // ---------------------------------------------------------------------------
  // FATE
  // ---------------------------------------------------------------------------
  carrier_t carrier;
  logic issue;
  logic conflict;
  logic full;
  logic opening;
  reason_t reason;
  burst_desc_t desc;
  chain_cfg_t chain_in;

  assign chain_in = '{
          nco_freq: i_cand.slot.cfg.nco_freq,
          sym_period: i_cand.slot.cfg.sym_period,
          sym_inc: i_cand.slot.cfg.sym_inc,
          rolloff: i_cand.slot.cfg.rolloff,
          tim_kp_shift: i_cand.slot.cfg.tim_kp_shift,
          tim_ki_shift: i_cand.slot.cfg.tim_ki_shift
      };

  assign carrier = i_cand.carrier;
  assign issue = i_cand.valid && i_run;
  assign conflict = i_cand.slot.overlap || (active_r[plan_slot(
      carrier
  )] && i_cand.slot.differ) || i_cand.late == '1;
  assign full = i_seq_busy[carrier];

  always_comb begin
    if (conflict) begin
      reason = REASON_PLAN_CONFLICT;
    end else if (i_cand.slot.payload_bad) begin
      reason = REASON_PAYLOAD_RULE;
    end else if (full) begin
      reason = REASON_QUEUE_FULL;
    end else begin
      reason = REASON_NONE;
    end
  end

  assign opening = issue && reason == REASON_NONE;

  always_comb begin
    desc.seq = seq_r[plan_slot(carrier)];
    desc.carrier = carrier;
    desc.superframe = i_cand.ptr.superframe;
    desc.entry = i_cand.ptr.entry;
    desc.bank = i_cand.ptr.bank;
    desc.modulation = i_cand.slot.modulation;
    desc.length_m1 = i_cand.slot.length_m1;
    desc.uw_index = i_cand.slot.uw_index;
    desc.uw_length = i_cand.slot.uw_length;
    desc.aperture = i_cand.slot.aperture;
    desc.cfg = i_cand.slot.cfg;

    o_ticket.valid = issue;
    o_ticket.carrier = carrier;
    o_ticket.seq = seq_r[plan_slot(carrier)];
    o_ticket.superframe = i_cand.ptr.superframe;
    o_ticket.entry = i_cand.ptr.entry;
    o_ticket.bank = i_cand.ptr.bank;
    o_ticket.dropped = reason != REASON_NONE;
    o_ticket.reason = reason;

    o_open = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_open[lane].valid = opening && lane_of(carrier) == 1'(lane);
      o_open[lane].cold  = !active_r[plan_slot(carrier)];
      o_open[lane].late  = i_cand.late;
      o_open[lane].desc  = desc;
    end
  end

  // ---------------------------------------------------------------------------
  // ENABLES
  // ---------------------------------------------------------------------------
  // An opening's need only replaces the held one when no earlier burst is
  // still waiting for its note, and never shortens it.
  function automatic logic [NEED_W-1:0] count_down(input logic [NEED_W-1:0] value);
    return (value != '0) ? value - 1'b1 : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // END OF THE LAST BURST
  // ---------------------------------------------------------------------------
  // The conflict test compares instants modulo 2^48, so an end that has been
  // kept for a quarter of the time base's range is dropped before it could
  // read as a future instant. The top bits of the age suffice for that.
  localparam logic [AGE_W-1:0] AGE_QUARTER = AGE_W'(2 ** (AGE_W - 2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= '0;
    end else begin
      for (int c = 0; c < PLAN_CARRIERS; c++) begin
        logic [AGE_W-1:0] age;
        age = i_time_top - last_end_r[c][TIME_W-1-:AGE_W];
        if (opening && carrier == plan_carrier(c)) begin
          last_valid_r[c] <= 1'b1;
        end else if (age >= AGE_QUARTER && age < 2 * AGE_QUARTER) begin
          last_valid_r[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      for (int c = 0; c < PLAN_CARRIERS; c++) begin
        seq_r[c] <= '0;
        last_end_r[c] <= '0;
        lane_count_r[c] <= '0;
        unnoted_r[c] <= '0;
        fifo_rd_r[c] <= '0;
        fifo_wr_r[c] <= '0;
        need_left_r[c] <= '0;
        noted_left_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < PLAN_CARRIERS; c++) begin
        logic here;
        logic open_c;
        logic note_c;
        logic detected_c;
        logic miss_c;
        logic end_c;
        logic [UNNOTED_W-1:0] earlier;
        logic [UNNOTED_W-1:0] unnoted_nxt;
        logic [LANE_COUNT_W-1:0] lane_nxt;
        logic [NEED_W-1:0] need_nxt;
        logic [NEED_W-1:0] noted_nxt;
        logic [NEED_W-1:0] candidate;
        logic feed_nxt;

        here = carrier == plan_carrier(c);
        open_c = opening && here;
        note_c = i_note[lane_of(plan_carrier(c))].valid &&
            i_note[lane_of(plan_carrier(c))].carrier == plan_carrier(c) && unnoted_r[c] != '0;
        detected_c = note_c && i_note[lane_of(plan_carrier(c))].detected;
        miss_c = note_c && !i_note[lane_of(plan_carrier(c))].detected;
        end_c = i_end[lane_of(plan_carrier(c))].valid &&
            i_end[lane_of(plan_carrier(c))].carrier == plan_carrier(c);

        // tickets
        if (issue && here) begin
          seq_r[c] <= seq_r[c] + 1'b1;
        end
        if (open_c) begin
          last_end_r[c] <= i_cand.slot.t_end;
          fifo_wr_r[c]  <= fifo_wr_r[c] + 1'b1;
        end
        if (note_c) begin
          fifo_rd_r[c] <= fifo_rd_r[c] + 1'b1;
        end

        // bursts in the lane and awaiting notes
        earlier = unnoted_r[c] - UNNOTED_W'(note_c);
        unnoted_nxt = earlier + UNNOTED_W'(open_c);
        lane_nxt = lane_count_r[c] + LANE_COUNT_W'(open_c) - LANE_COUNT_W'(miss_c) -
            LANE_COUNT_W'(end_c && lane_count_r[c] != '0);
        unnoted_r[c] <= unnoted_nxt;
        lane_count_r[c] <= lane_nxt;

        // feed-until, kept as clocks left
        need_nxt = count_down(need_left_r[c]);
        if (open_c) begin
          candidate = count_down(i_cand.slot.need);
          if (earlier == '0 || candidate > need_nxt) begin
            need_nxt = candidate;
          end
        end
        noted_nxt = count_down(noted_left_r[c]);
        if (detected_c) begin
          candidate = count_down(lowered_r[c][fifo_rd_r[c]]);
          if (candidate > noted_nxt) begin
            noted_nxt = candidate;
          end
        end
        need_left_r[c]  <= need_nxt;
        noted_left_r[c] <= noted_nxt;

        // active bit
        feed_nxt = (unnoted_nxt != '0 && need_nxt != '0) || noted_nxt != '0;
        active_r[c] <= open_c || (active_r[c] && (feed_nxt || lane_nxt != '0));
      end
    end
  end

  // chain settings and lowered needs of opened bursts
  always_ff @(posedge i_clk) begin
    if (opening) begin
      chain_r[plan_slot(carrier)] <= chain_in;
      lowered_r[plan_slot(carrier)][fifo_wr_r[plan_slot(carrier)]] <= i_cand.slot.lowered;
    end
  end

  always_comb begin
    o_feed = '0;
    o_active = '0;
    o_last_end = '0;
    o_last_valid = '0;
    o_chain = '0;
    for (int c = 0; c < PLAN_CARRIERS; c++) begin
      o_feed[plan_carrier(c)] = (unnoted_r[c] != '0 && need_left_r[c] != '0) ||
          noted_left_r[c] != '0;
      o_active[plan_carrier(c)] = active_r[c];
      o_last_end[c] = last_end_r[c];
      o_last_valid[c] = last_valid_r[c];
      o_chain[c] = chain_r[c];
    end
  end

  assign o_busy = |active_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  seq_t [NUM_CARRIERS-1:0] last_seq_r;
  logic [NUM_CARRIERS-1:0] seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else if (o_ticket.valid) begin
      seen_r[carrier] <= 1'b1;
      last_seq_r[carrier] <= o_ticket.seq;
    end
  end

  // tickets of a carrier carry consecutive sequence numbers
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ticket.valid && seen_r[carrier] |-> o_ticket.seq == last_seq_r[carrier] + 1'b1);

  // a ticket opens its burst exactly when it is not dropped
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ticket.valid |-> (o_open[0].valid || o_open[1].valid) == !o_ticket.dropped);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_open[0].valid && o_open[1].valid));

  // a saturated delay never reaches the lane
  assert property (@(posedge i_clk) disable iff (!i_rst_n) opening |-> i_cand.late != '1);

  for (genvar c = 0; c < PLAN_CARRIERS; c++) begin : g_carrier
    logic open_here;
    logic waiting;
    logic note_here;
    logic active_q_r;
    logic open_q_r;
    logic hold_q_r;
    logic [NEED_W-1:0] need_q_r;

    assign open_here = opening && carrier == plan_carrier(c);
    assign waiting = unnoted_r[c] != '0;
    assign note_here = i_note[lane_of(
        plan_carrier(c)
    )].valid && i_note[lane_of(
        plan_carrier(c)
    )].carrier == plan_carrier(
        c
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_q_r <= 1'b0;
        open_q_r   <= 1'b0;
        hold_q_r   <= 1'b0;
        need_q_r   <= '0;
      end else begin
        active_q_r <= active_r[c];
        open_q_r   <= open_here;
        hold_q_r   <= waiting && need_left_r[c] > 1 && !open_here;
        need_q_r   <= need_left_r[c];
      end
    end

    // the active bit rises only at an opening
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active_r[c] && !active_q_r |-> open_q_r);

    // it falls only with the feed ended and the lane empty
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !active_r[c] && active_q_r |-> !o_feed[plan_carrier(
        c
    )] && lane_count_r[c] == '0);

    // feed and lane bursts imply an active carrier
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_feed[plan_carrier(
        c
    )] || lane_count_r[c] != '0 |-> active_r[c]);

    // feed-until never drops below the need of the latest open burst
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        hold_q_r |-> need_left_r[c] == need_q_r - 1'b1 || !waiting);

    // notes come only for bursts awaiting them, and the queue never overflows
    assert property (@(posedge i_clk) disable iff (!i_rst_n) note_here |-> waiting);
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        open_here |-> unnoted_r[c] < UNNOTED_W'(UNNOTED_DEPTH) || note_here);
    assert property (@(posedge i_clk) disable iff (!i_rst_n) open_here |-> lane_count_r[c] != '1);
  end
`endif

endmodule
