// Record sequencer: ticket queues, drop runs and record assembly.
module sd_dma_seq
  import sd_pkg::*;
  import sd_dma_pkg::*;
#(
    parameter int unsigned CARRIERS = NUM_CARRIERS,
    localparam int unsigned CAR_W = (CARRIERS > 1) ? $clog2(CARRIERS) : 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  ticket_t                        i_ticket,
    input  outcome_t      [ NUM_LANES-1:0] i_miss,
    input  seq_outcome_t  [ NUM_LANES-1:0] i_lane_outcome,
    input  seq_outcome_t                   i_axi_outcome,
    input  hdr_note_t     [ NUM_LANES-1:0] i_hdr_note,
    input  rec_ring_cfg_t                  i_rec_ring,
    input  llr_ring_cfg_t [  CARRIERS-1:0] i_llr_ring,
    // record tables in the lanes
    output logic          [ NUM_LANES-1:0] o_tab_rd,
    output logic          [TAB_ADDR_W-1:0] o_tab_addr,
    input  est_entry_t    [ NUM_LANES-1:0] i_est,
    input  alloc_entry_t  [ NUM_LANES-1:0] i_alloc,
    // record buffer
    output rec_buf_t                       o_rec,
    input  logic          [           1:0] i_rec_beat,
    output logic          [AXI_DATA_W-1:0] o_rec_word,
    input  logic                           i_rec_take,
    input  logic                           i_rec_ack,
    output logic          [ REC_IDX_W-1:0] o_rec_wr,
    output logic          [  CARRIERS-1:0] o_busy,
    output logic                           o_rec_ring_full,
    output logic                           o_idle,
    // selected record, for checks
    output logic                           o_pop,
    output logic          [     CAR_W-1:0] o_pop_carrier,
    output seq_t                           o_pop_seq
);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_OPEN,
    SLOT_DONE
  } slot_state_t;

  localparam bit HAS_UNUSED = CARRIERS > UNUSED_CARRIER;
  localparam int unsigned UNUSED_INDEX = HAS_UNUSED ? UNUSED_CARRIER : 0;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  seq_t        [  CARRIERS-1:0]                         head_r;
  logic        [  CARRIERS-1:0][            QCNT_W-1:0] count_r;
  seq_t        [  CARRIERS-1:0]                         run_r;
  slot_state_t [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] state_r;
  status_t     [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] status_r;
  reason_t     [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] reason_r;
  logic        [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] hdr_r;  // estimates in the table
  logic        [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] alloc_r;  // LLR space allocated
  logic        [  CARRIERS-1:0][       RING_WORD_W-1:0] last_next_r;  // in words
  logic        [     CAR_W-1:0]                         rr_r;
  logic        [ REC_IDX_W-1:0]                         rec_issue_r;
  logic        [ REC_IDX_W-1:0]                         rec_wr_r;
  logic                                                 blocked_r;

  seq_t        [  CARRIERS-1:0]                         head_nxt;
  logic        [  CARRIERS-1:0][            QCNT_W-1:0] count_nxt;
  seq_t        [  CARRIERS-1:0]                         run_nxt;
  slot_state_t [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] state_nxt;
  status_t     [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] status_nxt;
  reason_t     [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] reason_nxt;
  logic        [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] hdr_nxt;
  logic        [  CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] alloc_nxt;

  // Record pipeline: select, table read, assembly
  logic                                                 p1_valid_r;
  logic                                                 p2_valid_r;
  logic        [     CAR_W-1:0]                         sel_carrier_r;
  seq_t                                                 sel_seq_r;
  logic                                                 sel_run_r;
  status_t                                              sel_status_r;
  reason_t                                              sel_reason_r;
  logic                                                 sel_hdr_r;
  logic                                                 sel_alloc_r;
  logic        [AXI_ADDR_W-1:0]                         sel_addr_r;
  logic                                                 rec_valid_r;
  logic                                                 next_past_r;  // RING_NEXT off the ring
  logic                                                 steps_pending;

  // ---------------------------------------------------------------------------
  // BUSY AND READY
  // ---------------------------------------------------------------------------
  logic        [  CARRIERS-1:0]                         ready;

  function automatic logic [SLOT_W-1:0] slot_of(input seq_t seq);
    return seq[SLOT_W-1:0];
  endfunction

  always_comb begin
    for (int c = 0; c < CARRIERS; c++) begin
      o_busy[c] = count_r[c] == QCNT_W'(TICKET_QUEUE_DEPTH) || run_r[c] != '0;
      if (count_r[c] != '0) ready[c] = state_r[c][slot_of(head_r[c])] == SLOT_DONE;
      else ready[c] = run_r[c] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // RECORD RING
  // ---------------------------------------------------------------------------
  logic                 ring_full;
  logic                 pipe_free;
  logic [REC_IDX_W-1:0] issue_index;
  logic [REC_IDX_W-1:0] issue_next;
  logic [REC_IDX_W-1:0] read_index;
  logic                 ring_full_r;
  logic [REC_IDX_W-1:0] issue_index_r;  // address of the next record
  logic [REC_IDX_W-1:0] issue_next_r;
  logic                 issue_past_r;
  logic                 issue_wrap_r;

  // Indices past a ring that software has cut count as 0.
  assign issue_index = rec_issue_r >= i_rec_ring.size ? '0 : rec_issue_r;
  assign read_index = i_rec_ring.rd >= i_rec_ring.size ? '0 : i_rec_ring.rd;
  assign issue_next = {1'b0, issue_index} + 1'b1 >= {1'b0, i_rec_ring.size} ? '0
                                                                             : issue_index + 1'b1;

  // The ring state of the next pick is registered, so that the ring
  // settings do not lead the pick path. A pick comes at most every fourth
  // clock, so the registers always hold the present issue index.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) ring_full_r <= 1'b1;
    else ring_full_r <= i_rec_ring.size < 16'd2 || issue_next == read_index;
  end

  always_ff @(posedge i_clk) begin
    issue_index_r <= issue_index;
    issue_next_r  <= issue_next;
    issue_past_r  <= rec_issue_r >= i_rec_ring.size;
    issue_wrap_r  <= issue_next == '0;
  end

  assign ring_full = ring_full_r;
  assign pipe_free = !p1_valid_r && !p2_valid_r && !rec_valid_r;

  // ---------------------------------------------------------------------------
  // SELECT
  // ---------------------------------------------------------------------------
  logic             pick;
  logic [CAR_W-1:0] pick_carrier;
  logic             found;

  always_comb begin
    found = 1'b0;
    pick_carrier = '0;
    for (int k = 0; k < CARRIERS; k++) begin
      logic [CAR_W:0] probe;
      probe = {1'b0, rr_r} + (CAR_W + 1)'(k);
      if (probe >= (CAR_W + 1)'(CARRIERS)) probe = probe - (CAR_W + 1)'(CARRIERS);
      if (!found && ready[CAR_W'(probe)]) begin
        found = 1'b1;
        pick_carrier = CAR_W'(probe);
      end
    end
  end

  assign pick = found && pipe_free && !ring_full;

  // REC_WR steps at each write response as the issue index stepped at that
  // record's pick, so that a ring size written while records are outstanding
  // cannot move it away from where they went. Responses come in pick order,
  // so REC_WR then holds the issue index of the pick, and two flags of the
  // step are enough.
  logic [1:0] step_out;  // past, wrap

  sd_dma_fifo #(
      .WIDTH(2),
      .DEPTH(MAX_OUTSTANDING + 1)
  ) u_step_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (pick),
      .i_data ({issue_past_r, issue_wrap_r}),
      .i_pop  (i_rec_ack),
      .o_data (step_out),
      .o_valid(steps_pending),
      .o_count()
  );

  // ---------------------------------------------------------------------------
  // QUEUE UPDATE
  // ---------------------------------------------------------------------------
  always_comb begin
    head_nxt   = head_r;
    count_nxt  = count_r;
    run_nxt    = run_r;
    state_nxt  = state_r;
    status_nxt = status_r;
    reason_nxt = reason_r;
    hdr_nxt    = hdr_r;
    alloc_nxt  = alloc_r;

    // record leaves the queue or the run
    if (pick) begin
      head_nxt[pick_carrier] = head_r[pick_carrier] + 1'b1;
      if (count_r[pick_carrier] != '0) begin
        count_nxt[pick_carrier] = count_r[pick_carrier] - 1'b1;
        state_nxt[pick_carrier][slot_of(head_r[pick_carrier])] = SLOT_FREE;
      end else begin
        run_nxt[pick_carrier] = run_r[pick_carrier] - 1'b1;
      end
    end

    // outcomes of opened tickets
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_miss[lane].valid) begin
        state_nxt[CAR_W'(i_miss[lane].carrier)][slot_of(i_miss[lane].seq)]  = SLOT_DONE;
        status_nxt[CAR_W'(i_miss[lane].carrier)][slot_of(i_miss[lane].seq)] = STATUS_MISSED;
        reason_nxt[CAR_W'(i_miss[lane].carrier)][slot_of(i_miss[lane].seq)] = REASON_NONE;
      end
      if (i_lane_outcome[lane].valid) begin
        state_nxt[CAR_W'(i_lane_outcome[lane].carrier)][slot_of(i_lane_outcome[lane].seq)] =
            SLOT_DONE;
        status_nxt[CAR_W'(i_lane_outcome[lane].carrier)][slot_of(i_lane_outcome[lane].seq)] =
            i_lane_outcome[lane].status;
        reason_nxt[CAR_W'(i_lane_outcome[lane].carrier)][slot_of(i_lane_outcome[lane].seq)] =
            i_lane_outcome[lane].reason;
      end
      if (i_hdr_note[lane].valid) begin
        hdr_nxt[CAR_W'(i_hdr_note[lane].carrier)][i_hdr_note[lane].slot] = 1'b1;
        alloc_nxt[CAR_W'(i_hdr_note[lane].carrier)][i_hdr_note[lane].slot] = i_hdr_note[lane].alloc;
      end
    end
    if (i_axi_outcome.valid) begin
      state_nxt[CAR_W'(i_axi_outcome.carrier)][slot_of(i_axi_outcome.seq)]  = SLOT_DONE;
      status_nxt[CAR_W'(i_axi_outcome.carrier)][slot_of(i_axi_outcome.seq)] = i_axi_outcome.status;
      reason_nxt[CAR_W'(i_axi_outcome.carrier)][slot_of(i_axi_outcome.seq)] = i_axi_outcome.reason;
    end

    // Ticket. busy is built from the registers of this clock, so sd_btp has
    // already seen a full queue or a pending run and dropped the entry.
    if (i_ticket.valid) begin
      if (o_busy[CAR_W'(i_ticket.carrier)]) begin
        run_nxt[CAR_W'(i_ticket.carrier)] = run_nxt[CAR_W'(i_ticket.carrier)] + 1'b1;
      end else begin
        state_nxt[CAR_W'(i_ticket.carrier)][slot_of(i_ticket.seq)] = i_ticket.dropped ? SLOT_DONE :
            SLOT_OPEN;
        status_nxt[CAR_W'(i_ticket.carrier)][slot_of(i_ticket.seq)] = STATUS_DROPPED;
        reason_nxt[CAR_W'(i_ticket.carrier)][slot_of(i_ticket.seq)] = i_ticket.reason;
        hdr_nxt[CAR_W'(i_ticket.carrier)][slot_of(i_ticket.seq)] = 1'b0;
        alloc_nxt[CAR_W'(i_ticket.carrier)][slot_of(i_ticket.seq)] = 1'b0;
        count_nxt[CAR_W'(i_ticket.carrier)] = count_nxt[CAR_W'(i_ticket.carrier)] + 1'b1;
      end
    end

    // Carrier 8 has no channel, so its state is held at zero and synthesis
    // removes it.
    if (HAS_UNUSED) begin
      head_nxt[UNUSED_INDEX]   = '0;
      count_nxt[UNUSED_INDEX]  = '0;
      run_nxt[UNUSED_INDEX]    = '0;
      state_nxt[UNUSED_INDEX]  = '{default: SLOT_FREE};
      status_nxt[UNUSED_INDEX] = '{default: STATUS_DETECTED};
      reason_nxt[UNUSED_INDEX] = '{default: REASON_NONE};
      hdr_nxt[UNUSED_INDEX]    = '0;
      alloc_nxt[UNUSED_INDEX]  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      count_r <= '0;
      run_r   <= '0;
      for (int c = 0; c < CARRIERS; c++) begin
        for (int s = 0; s < TICKET_QUEUE_DEPTH; s++) state_r[c][s] <= SLOT_FREE;
      end
      rr_r <= '0;
    end else begin
      head_r  <= head_nxt;
      count_r <= count_nxt;
      run_r   <= run_nxt;
      state_r <= state_nxt;
      if (pick) begin
        rr_r <= (pick_carrier == CAR_W'(CARRIERS - 1)) ? '0 : pick_carrier + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    status_r <= status_nxt;
    reason_r <= reason_nxt;
    hdr_r    <= hdr_nxt;
    alloc_r  <= alloc_nxt;
  end

  // Plan identity of each queued ticket
  id_entry_t id_wdata;
  id_entry_t id_rdata;

  assign id_wdata = '{
          superframe: i_ticket.superframe,
          entry: i_ticket.entry,
          bank: i_ticket.bank
      };

  sd_ram_tp #(
      .WORDS(CARRIERS * TICKET_QUEUE_DEPTH),
      .WIDTH($bits(id_entry_t))
  ) u_id_ram (
      .i_clk  (i_clk),
      .i_wen  (i_ticket.valid && !o_busy[CAR_W'(i_ticket.carrier)]),
      .i_waddr({CAR_W'(i_ticket.carrier), slot_of(i_ticket.seq)}),
      .i_wdata(id_wdata),
      .i_wmask({$bits(id_entry_t) {1'b1}}),
      .i_ren  (pick),
      .i_raddr({pick_carrier, slot_of(head_r[pick_carrier])}),
      .o_rdata(id_rdata)
  );

  always_comb begin
    o_tab_rd = '0;
    o_tab_rd[lane_of(carrier_t'(pick_carrier))] = pick && count_r[pick_carrier] != '0;
  end
  assign o_tab_addr = {LANE_CAR_W'(pick_carrier), slot_of(head_r[pick_carrier])};

  // Table words of the selected record
  record_t                        record;
  est_entry_t                     est;
  alloc_entry_t                   alloc;
  logic         [RING_WORD_W-1:0] ring_next_words;

  assign est = i_est[lane_of(carrier_t'(sel_carrier_r))];
  assign alloc = i_alloc[lane_of(carrier_t'(sel_carrier_r))];

  // A RING_NEXT at or beyond the carrier's present LLR_SIZE reads 0, where
  // its next allocation starts.
  assign ring_next_words = !sel_run_r && sel_alloc_r ? alloc.ring_next[RING_OFS_W-1:3]
                                                      : last_next_r[sel_carrier_r];

  // ---------------------------------------------------------------------------
  // RECORD PIPELINE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      p2_valid_r  <= 1'b0;
      rec_valid_r <= 1'b0;
      rec_issue_r <= '0;
      rec_wr_r    <= '0;
      blocked_r   <= 1'b0;
      last_next_r <= '0;
      next_past_r <= 1'b0;
    end else begin
      p1_valid_r <= pick;
      p2_valid_r <= p1_valid_r;
      if (pick) rec_issue_r <= issue_next_r;
      if (i_rec_ack) begin
        if (step_out[0]) rec_wr_r <= '0;
        else if (step_out[1]) rec_wr_r <= REC_IDX_W'(1);
        else rec_wr_r <= rec_wr_r + 1'b1;
      end
      if (p2_valid_r)
        next_past_r <= ring_next_words >= i_llr_ring[sel_carrier_r].size[RING_OFS_W-1:3];
      if (p2_valid_r) rec_valid_r <= 1'b1;
      else if (i_rec_take) rec_valid_r <= 1'b0;
      if (p2_valid_r && !sel_run_r && sel_alloc_r) begin
        last_next_r[sel_carrier_r] <=
            i_alloc[lane_of(carrier_t'(sel_carrier_r))].ring_next[RING_OFS_W-1:3];
      end
      if (HAS_UNUSED) last_next_r[UNUSED_INDEX] <= '0;
      blocked_r <= found && pipe_free && ring_full;
    end
  end

  // The selected record's fields are loaded at the pick and held until the
  // record buffer is taken, because no pick comes before that.
  always_ff @(posedge i_clk) begin
    if (pick) begin
      sel_carrier_r <= pick_carrier;
      sel_seq_r     <= head_r[pick_carrier];
      sel_run_r     <= count_r[pick_carrier] == '0;
      sel_status_r  <= status_r[pick_carrier][slot_of(head_r[pick_carrier])];
      sel_reason_r  <= reason_r[pick_carrier][slot_of(head_r[pick_carrier])];
      sel_hdr_r     <= hdr_r[pick_carrier][slot_of(head_r[pick_carrier])];
      sel_alloc_r   <= alloc_r[pick_carrier][slot_of(head_r[pick_carrier])];
      sel_addr_r    <= i_rec_ring.base + AXI_ADDR_W'({issue_index_r, 5'b00000});
    end
  end

  // Assembly. RING_NEXT is the burst's own allocation end, or the value of
  // the carrier's previous record. The record is formed from the selected
  // fields and the table read data while it waits in the buffer, because no
  // table is read again before it is taken and a macro keeps its last read
  // word.
  always_comb begin
    record           = '0;
    record.seq       = sel_seq_r;
    record.carrier   = carrier_t'(sel_carrier_r);
    record.ring_next = next_past_r ? '0 : {ring_next_words, 3'b000};
    if (sel_run_r) begin
      record.status = STATUS_DROPPED;
      record.reason = REASON_QUEUE_FULL;
    end else begin
      record.status     = sel_status_r;
      record.reason     = sel_reason_r;
      record.id_valid   = 1'b1;
      record.superframe = id_rdata.superframe;
      record.entry      = id_rdata.entry;
      record.bank       = id_rdata.bank;
      if (sel_alloc_r) record.llr_offset = alloc.llr_offset;
      if (sel_status_r == STATUS_DETECTED) record.llr_length = alloc.llr_length;
      if (sel_hdr_r) begin
        record.modulation   = est.modulation;
        record.llr6         = est.llr6;
        record.freq         = est.freq;
        record.phase        = est.phase;
        record.timing       = est.timing;
        record.amplitude    = est.amplitude;
        record.snr_db       = est.snr_db;
        record.metric       = est.metric;
        record.start_offset = est.start_offset;
      end
    end
  end

  logic [REC_BEATS-1:0][AXI_DATA_W-1:0] record_words;

  assign record_words = record;

  always_comb begin
    o_rec        = '0;
    o_rec.valid  = rec_valid_r;
    o_rec.addr   = sel_addr_r;
    o_rec.status = record.status;
  end
  assign o_rec_word = record_words[i_rec_beat];
  assign o_rec_wr = rec_wr_r;
  assign o_rec_ring_full = found && pipe_free && ring_full && !blocked_r;
  assign o_pop = pick;
  assign o_pop_carrier = pick_carrier;
  assign o_pop_seq = head_r[pick_carrier];

  always_comb begin
    o_idle = pipe_free;
    for (int c = 0; c < CARRIERS; c++) begin
      if (count_r[c] != '0 || run_r[c] != '0) o_idle = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // tickets arrive in sequence order, and a full queue or a run only takes drops
  // A busy carrier's ticket can carry any reason of issue, because sd_btp ranks
  // plan conflict and payload rule ahead of queue full. Its run record still
  // says queue full.
  a_ticket_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ticket.valid |-> i_ticket.seq == head_r[CAR_W'(i_ticket.carrier)]
          + seq_t'(count_r[CAR_W'(i_ticket.carrier)]) + run_r[CAR_W'(i_ticket.carrier)]);
  a_run_takes_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_ticket.valid && o_busy[CAR_W'(i_ticket.carrier)])
      |-> (i_ticket.dropped && i_ticket.reason inside {REASON_PLAN_CONFLICT, REASON_PAYLOAD_RULE,
      REASON_QUEUE_FULL}));
  a_run_not_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ticket.valid |-> run_r[CAR_W'(i_ticket.carrier)] != '1);
  a_run_behind_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ticket.valid |-> count_r[CAR_W'(i_ticket.carrier)] <= QCNT_W'(TICKET_QUEUE_DEPTH));

  // an outcome finds its ticket open in the queue
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_outcome_checks
    a_miss_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_miss[lane].valid |->
        (state_r[CAR_W'(i_miss[lane].carrier)][slot_of(
        i_miss[lane].seq
    )] == SLOT_OPEN && seq_t'(i_miss[lane].seq - head_r[CAR_W'(i_miss[lane].carrier)]) <
        seq_t'(count_r[CAR_W'(i_miss[lane].carrier)])));
    a_lane_outcome_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_lane_outcome[lane].valid |->
        (state_r[CAR_W'(i_lane_outcome[lane].carrier)][slot_of(
        i_lane_outcome[lane].seq
    )] == SLOT_OPEN && seq_t'(i_lane_outcome[lane].seq - head_r[CAR_W'(i_lane_outcome[lane].carrier)
                              ]) < seq_t'(count_r[CAR_W'(i_lane_outcome[lane].carrier)])));
  end
  a_axi_outcome_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axi_outcome.valid |->
      (state_r[CAR_W'(i_axi_outcome.carrier)][slot_of(
      i_axi_outcome.seq
  )] == SLOT_OPEN && seq_t'(i_axi_outcome.seq - head_r[CAR_W'(i_axi_outcome.carrier)]) <
      seq_t'(count_r[CAR_W'(i_axi_outcome.carrier)])));
  a_one_outcome_per_clock_and_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_miss[0].valid && i_axi_outcome.valid) |->
      (i_miss[0].carrier != i_axi_outcome.carrier || i_miss[0].seq != i_axi_outcome.seq));

  // record buffer never overwritten
  a_record_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p2_valid_r |-> !rec_valid_r);
  a_take_full_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_take |-> rec_valid_r);
  a_record_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rec_valid_r && !i_rec_take) |=> $stable(
      record_words
  ) && $stable(
      o_rec
  ));
  a_no_unused_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ticket.valid |-> !HAS_UNUSED || i_ticket.carrier != carrier_t'(UNUSED_CARRIER));
  a_ring_next_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (p2_valid_r && !sel_run_r && sel_alloc_r) |-> alloc.ring_next[2:0] == '0);
  a_rec_wr_caught_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !steps_pending |-> rec_wr_r == rec_issue_r);
  a_pick_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick |-> ready[pick_carrier]);

  // records of a carrier leave in sequence order, one per ticket
  seq_t [CARRIERS-1:0] next_record_seq;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) next_record_seq <= '0;
    else if (pick) next_record_seq[pick_carrier] <= next_record_seq[pick_carrier] + 1'b1;
  end
  a_record_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick |-> head_r[pick_carrier] == next_record_seq[pick_carrier]);
`endif

endmodule
