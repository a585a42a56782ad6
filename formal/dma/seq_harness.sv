// Proof harness of the record sequencer at two carriers.
module seq_harness
  import sd_pkg::*;
  import sd_dma_pkg::*;
(
    input logic    i_clk,
    input logic    i_ticket_valid,
    input logic    i_ticket_carrier,
    input logic    i_ticket_other_drop,
    input logic    i_miss_valid,
    input logic    i_miss_carrier,
    input logic [SLOT_W-1:0] i_miss_slot,
    input logic    i_axi_valid,
    input logic    i_axi_carrier,
    input logic [SLOT_W-1:0] i_axi_slot,
    input logic    i_take,
    input logic    i_ack,
    input logic    i_sw_read
);

  localparam int unsigned CARRIERS = 2;
  localparam int unsigned PEND_MAX = 7;

  logic rst_n = 1'b0;
  always_ff @(posedge i_clk) rst_n <= 1'b1;

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  ticket_t ticket;
  outcome_t [NUM_LANES-1:0] miss;
  seq_outcome_t [NUM_LANES-1:0] lane_outcome;
  seq_outcome_t axi_outcome;
  hdr_note_t [NUM_LANES-1:0] hdr_note;
  rec_ring_cfg_t rec_ring;
  rec_buf_t rec;
  logic [REC_IDX_W-1:0] rec_wr;
  logic [CARRIERS-1:0] busy;
  logic pop;
  logic pop_carrier;
  seq_t pop_seq;
  logic idle;
  logic ring_full_pulse;
  logic [NUM_LANES-1:0] tab_rd;
  logic [TAB_ADDR_W-1:0] tab_addr;

  seq_t [CARRIERS-1:0] next_ticket;  // plan's next sequence number
  seq_t [CARRIERS-1:0] next_record;  // expected next record
  logic [CARRIERS-1:0][3:0] pending;  // tickets without a record
  // opened tickets without an outcome, by slot
  logic [CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] open_r;
  seq_t [CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] open_seq_r;
  logic [1:0] acks_due;
  logic [15:0] sw_rd;

  wire ticket_ok = i_ticket_valid && pending[i_ticket_carrier] < 4'(PEND_MAX);
  wire miss_ok = i_miss_valid && open_r[i_miss_carrier][i_miss_slot];
  wire axi_ok = i_axi_valid && open_r[i_axi_carrier][i_axi_slot]
      && !(miss_ok && i_miss_carrier == i_axi_carrier && i_miss_slot == i_axi_slot);

  always_comb begin
    ticket = '0;
    ticket.valid = ticket_ok;
    ticket.carrier = carrier_t'(i_ticket_carrier);
    ticket.seq = next_ticket[i_ticket_carrier];
    ticket.dropped = busy[i_ticket_carrier] || i_ticket_other_drop;
    ticket.reason = i_ticket_other_drop ? REASON_PLAN_CONFLICT
        : busy[i_ticket_carrier] ? REASON_QUEUE_FULL : REASON_NONE;
    miss = '0;
    miss[0].valid = miss_ok;
    miss[0].carrier = carrier_t'(i_miss_carrier);
    miss[0].seq = open_seq_r[i_miss_carrier][i_miss_slot];
    miss[0].status = STATUS_MISSED;
    axi_outcome = '0;
    axi_outcome.valid = axi_ok;
    axi_outcome.carrier = carrier_t'(i_axi_carrier);
    axi_outcome.seq = open_seq_r[i_axi_carrier][i_axi_slot];
    axi_outcome.status = STATUS_DETECTED;
    lane_outcome = '0;
    hdr_note = '0;
    rec_ring = '0;
    rec_ring.size = 16'd3;
    rec_ring.rd = sw_rd;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      next_ticket <= '0;
      next_record <= '0;
      pending <= '0;
      open_r <= '0;
      acks_due <= '0;
      sw_rd <= '0;
    end else begin
      for (int c = 0; c < CARRIERS; c++) begin
        pending[c] <= pending[c] + 4'(ticket_ok && i_ticket_carrier == 1'(c)) - 4'(pop && pop_carrier == 1'(c));
      end
      if (ticket_ok) begin
        next_ticket[i_ticket_carrier] <= next_ticket[i_ticket_carrier] + 1'b1;
        if (!ticket.dropped) begin
          open_r[i_ticket_carrier][next_ticket[i_ticket_carrier][SLOT_W-1:0]] <= 1'b1;
          open_seq_r[i_ticket_carrier][next_ticket[i_ticket_carrier][SLOT_W-1:0]] <= next_ticket[i_ticket_carrier];
        end
      end
      if (miss_ok) open_r[i_miss_carrier][i_miss_slot] <= 1'b0;
      if (axi_ok) open_r[i_axi_carrier][i_axi_slot] <= 1'b0;
      if (pop) next_record[pop_carrier] <= next_record[pop_carrier] + 1'b1;
      acks_due <= acks_due + 2'(i_take && rec.valid) - 2'(i_ack && acks_due != 0);
      if (i_sw_read && sw_rd != rec_wr) sw_rd <= (sw_rd == 16'd2) ? 16'd0 : sw_rd + 1'b1;
    end
  end

  sd_dma_seq #(
      .CARRIERS(CARRIERS)
  ) u_seq (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_ticket       (ticket),
      .i_miss         (miss),
      .i_lane_outcome (lane_outcome),
      .i_axi_outcome  (axi_outcome),
      .i_hdr_note     (hdr_note),
      .i_rec_ring     (rec_ring),
      .i_llr_ring     ('0),
      .o_tab_rd       (tab_rd),
      .o_tab_addr     (tab_addr),
      .i_est          ('0),
      .i_alloc        ('0),
      .o_rec          (rec),
      .i_rec_beat     (2'd0),
      .o_rec_word     (),
      .i_rec_take     (i_take && rec.valid),
      .i_rec_ack      (i_ack && acks_due != 0),
      .o_rec_wr       (rec_wr),
      .o_busy         (busy),
      .o_rec_ring_full(ring_full_pulse),
      .o_idle         (idle),
      .o_pop          (pop),
      .o_pop_carrier  (pop_carrier),
      .o_pop_seq      (pop_seq)
  );

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // Records leave a carrier in sequence order, so none is lost or duplicated.
  // The checks are combinational, so that an induction step sees every one of
  // them in each clock it assumes.
`ifdef FORMAL
  always_comb begin
    if (rst_n) begin
      if (pop) assert (pop_seq == next_record[pop_carrier]);
      for (int c = 0; c < CARRIERS; c++) begin
        // every ticket without a record is queued or in the run
        assert (seq_t'(next_ticket[c] - next_record[c]) == seq_t'(pending[c]));
        assert (pending[c] == 4'(u_seq.count_r[c]) + 4'(u_seq.run_r[c]));
        assert (u_seq.head_r[c] == next_record[c]);
        // an open ticket is always in the queue, never in the run
        for (int s = 0; s < TICKET_QUEUE_DEPTH; s++) begin
          if (open_r[c][s]) assert (u_seq.state_r[c][s] == 2'd1);
        end
      end
      // progress: a ready head with ring room and a free pipeline leaves now
      if ((u_seq.ready != '0) && u_seq.pipe_free && !u_seq.ring_full) assert (pop);

      // STRENGTHENING INVARIANTS
      // They make the properties above inductive and are proved with them.
      for (int c = 0; c < CARRIERS; c++) begin
        // the queue holds at most its depth, and only its window of slots
        // is taken
        assert (u_seq.count_r[c] <= QCNT_W'(TICKET_QUEUE_DEPTH));
        assert (pending[c] <= 4'(PEND_MAX));
        assert (u_seq.run_r[c] <= seq_t'(PEND_MAX));
        for (int s = 0; s < TICKET_QUEUE_DEPTH; s++) begin
          logic [SLOT_W-1:0] offset;
          offset = SLOT_W'(s) - u_seq.head_r[c][SLOT_W-1:0];
          assert ((u_seq.state_r[c][s] != 2'd0) == (QCNT_W'(offset) < u_seq.count_r[c]));
          assert (u_seq.state_r[c][s] != 2'd3);
          // an open ticket sits in its own slot of the window
          if (open_r[c][s]) begin
            assert (open_seq_r[c][s][SLOT_W-1:0] == SLOT_W'(s));
            assert (seq_t'(open_seq_r[c][s] - u_seq.head_r[c]) < seq_t'(u_seq.count_r[c]));
          end
        end
      end
      // one record in the pipeline at a time
      assert (32'(u_seq.p1_valid_r) + 32'(u_seq.p2_valid_r) + 32'(u_seq.rec_valid_r) <= 1);
    end
  end
`else
  // The same properties for simulation.
  assert property (@(posedge i_clk) disable iff (!rst_n) pop |-> pop_seq == next_record[pop_carrier]);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      (u_seq.ready != '0) && u_seq.pipe_free && !u_seq.ring_full |-> pop);
  assert property (@(posedge i_clk) disable iff (!rst_n)
      32'(u_seq.p1_valid_r) + 32'(u_seq.p2_valid_r) + 32'(u_seq.rec_valid_r) <= 1);

  for (genvar c = 0; c < CARRIERS; c++) begin : g_carrier
    assert property (@(posedge i_clk) disable iff (!rst_n)
        seq_t'(next_ticket[c] - next_record[c]) == seq_t'(pending[c]));
    assert property (@(posedge i_clk) disable iff (!rst_n)
        pending[c] == 4'(u_seq.count_r[c]) + 4'(u_seq.run_r[c]));
    assert property (@(posedge i_clk) disable iff (!rst_n) u_seq.head_r[c] == next_record[c]);
    assert property (@(posedge i_clk) disable iff (!rst_n)
        u_seq.count_r[c] <= QCNT_W'(TICKET_QUEUE_DEPTH));
    assert property (@(posedge i_clk) disable iff (!rst_n) pending[c] <= 4'(PEND_MAX));
    assert property (@(posedge i_clk) disable iff (!rst_n) u_seq.run_r[c] <= seq_t'(PEND_MAX));

    for (genvar s = 0; s < TICKET_QUEUE_DEPTH; s++) begin : g_slot
      logic [SLOT_W-1:0] offset;
      assign offset = SLOT_W'(s) - u_seq.head_r[c][SLOT_W-1:0];
      assert property (@(posedge i_clk) disable iff (!rst_n)
          open_r[c][s] |-> u_seq.state_r[c][s] == 2'd1);
      assert property (@(posedge i_clk) disable iff (!rst_n)
          (u_seq.state_r[c][s] != 2'd0) == (QCNT_W'(offset) < u_seq.count_r[c]));
      assert property (@(posedge i_clk) disable iff (!rst_n) u_seq.state_r[c][s] != 2'd3);
      assert property (@(posedge i_clk) disable iff (!rst_n)
          open_r[c][s] |-> open_seq_r[c][s][SLOT_W-1:0] == SLOT_W'(s) &&
          seq_t'(open_seq_r[c][s] - u_seq.head_r[c]) < seq_t'(u_seq.count_r[c]));
    end
  end
`endif

endmodule
