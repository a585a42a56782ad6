// Payload readout: per-carrier contexts, scheduler, ring read port and interpolation.
module sd_est_readout
  import sd_pkg::*;
  import sd_est_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  sym_num_t    [LANE_CHANNELS-1:0] i_wsym,
    input  logic                            i_write_busy,
    input  logic                            i_seam_valid,
    input  logic        [    LANE_CH_W-1:0] i_seam_carrier,
    input  seq_t                            i_seam_ticket,
    input  sym_num_t                        i_seam_sym,
    input  logic                            i_uw_req,
    input  logic        [    LANE_CH_W-1:0] i_uw_carrier,
    input  sym_num_t                        i_uw_sym,
    output logic                            o_uw_grant,
    output logic                            o_uw_rd_valid,
    input  logic                            i_res_valid,
    input  est_result_t                     i_res,
    output logic                            o_res_ready,
    output logic                            o_rd_en,
    output logic        [    LANE_CH_W-1:0] o_rd_carrier,
    output sym_num_t                        o_rd_sym,
    input  ring_pair_t                      i_rd_data,
    output sym_item_t                       o_sym,
    output burst_hdr_t                      o_hdr
);

  localparam logic [GAP_W-1:0] MIN_GAP = GAP_W'(TRK_LOOP_LATENCY);

  typedef struct packed {
    carrier_t carrier;
    logic first;
    logic last;
    logic dropped;
    logic [LEN_M1_W-1:0] index;
  } out_tag_t;

  typedef struct packed {
    logic valid;
    logic uw;
    logic [LANE_CH_W-1:0] lane_ch;
    logic straight;
    logic seam_gap;  // seam symbol interpolated across the step
    logic neg;
    logic [MU_W-1:0] mu;
    out_tag_t out;
  } rd_tag_t;

  // ---------------------------------------------------------------------------
  // CONTEXTS AND SEAMS
  // ---------------------------------------------------------------------------
  logic [LANE_CHANNELS-1:0] busy_r;
  carrier_t carrier_r[LANE_CHANNELS];
  seq_t ticket_r[LANE_CHANNELS];
  sym_num_t next_sym_r[LANE_CHANNELS];
  logic [LEN_M1_W-1:0] index_r[LANE_CHANNELS];
  logic [LEN_M1_W-1:0] last_index_r[LANE_CHANNELS];
  logic [MU_W-1:0] mu_r[LANE_CHANNELS];
  logic neg_r[LANE_CHANNELS];
  logic seam_gap_r[LANE_CHANNELS];
  ring_sym_t hist_r[LANE_CHANNELS];
  logic [GAP_W-1:0] gap_r[LANE_CHANNELS];
  logic seam_valid_r[LANE_CHANNELS][2];  // indexed by the ticket's lowest bit
  seq_t seam_ticket_r[LANE_CHANNELS][2];
  sym_num_t seam_sym_r[LANE_CHANNELS][2];

  function automatic logic seam_passed(input logic [LANE_CH_W-1:0] ch, input seq_t ticket,
                                       input sym_num_t sym);
    return seam_valid_r[ch][ticket[0]] && seam_ticket_r[ch][ticket[0]] == ticket &&
        $signed(sym - seam_sym_r[ch][ticket[0]]) >= 0;
  endfunction

  function automatic logic at_seam(input logic [LANE_CH_W-1:0] ch, input seq_t ticket,
                                   input sym_num_t sym);
    return seam_valid_r[ch][ticket[0]] && seam_ticket_r[ch][ticket[0]] == ticket &&
        sym == seam_sym_r[ch][ticket[0]];
  endfunction

  // sd_mf clamps a seam instant that lies before its current interpolation
  // interval to the interval's start, so after a negative step the seam item
  // can lie up to one input sample after the previous mid strobe. When the mid
  // sample lies less than one input sample (sym_inc / 2 symbols) before the
  // corrected instant, the seam item is not used and the symbol is
  // interpolated from the samples on both sides of the step.
  function automatic logic seam_in_gap(input logic signed [15:0] tau,
                                       input logic [SYM_INC_W-1:0] sym_inc);
    logic signed [16:0] mid_distance;
    mid_distance = 17'sd16384 + 17'(tau);
    return tau < 0 && mid_distance < signed'(17'(sym_inc >> 10));
  endfunction

  function automatic logic [1:0] ring_state(input logic [LANE_CH_W-1:0] ch, input sym_num_t sym,
                                            input logic need_next);
    logic signed [SYM_W-1:0] ahead;
    ahead = $signed(i_wsym[ch] - sym);
    // [1]: overwritten, [0]: readable
    return {ahead >= $signed(SYM_W'(RING_SYMBOLS)), need_next ? ahead >= 1 : ahead >= 0};
  endfunction

  // Ring requests in flight, two clocks
  rd_tag_t tag_r[2];
  rd_tag_t ret_tag;

  // ---------------------------------------------------------------------------
  // HANDOFF OF A FINISHED ESTIMATE
  // ---------------------------------------------------------------------------
  logic [LANE_CH_W-1:0] res_ch;
  logic res_straight;
  logic res_in_gap;
  logic res_gap;
  logic res_neg;
  logic [1:0] res_ring;
  logic res_drop;
  logic res_free;
  logic handoff;
  logic hdr_pending_r;
  logic [LEN_M1_W-1:0] res_index;

  assign res_ch = i_res.hdr.desc.carrier[LANE_CH_W-1:0];
  assign res_neg = i_res.hdr.timing < 0;
  assign res_straight = seam_passed(res_ch, i_res.hdr.desc.seq, i_res.first_sym);
  assign res_in_gap = seam_in_gap(i_res.hdr.timing, i_res.hdr.desc.sym_inc);
  assign res_gap = res_in_gap && at_seam(res_ch, i_res.hdr.desc.seq, i_res.first_sym);
  assign res_ring = ring_state(res_ch, i_res.first_sym, (!res_straight && !res_neg) || res_gap);
  assign res_drop = i_res.dropped || res_ring[1];
  assign res_free = !busy_r[res_ch] && gap_r[res_ch] >= MIN_GAP && !hdr_pending_r;
  assign handoff = i_res_valid && res_free && (res_drop || (res_ring[0] && !i_write_busy));

  // The estimator's result register stays the header bus until the burst's
  // first item has left, so the result is released then, not at the handoff.
  assign o_res_ready = o_sym.valid && o_sym.first;
  assign o_hdr = burst_hdr_of(i_res.hdr);
  assign res_index = LEN_M1_W'(i_res.uw_len);

  // ---------------------------------------------------------------------------
  // SCHEDULER
  // ---------------------------------------------------------------------------
  logic [LANE_CHANNELS-1:0] cand_read;
  logic [LANE_CHANNELS-1:0] cand_drop;
  logic [LANE_CHANNELS-1:0] straight_now;
  logic [LANE_CHANNELS-1:0] gap_now;
  logic [LANE_CHANNELS-1:0] eligible;
  logic [LANE_CH_W-1:0] rr_r;
  logic prefer_uw_r;
  logic read_port_free;
  logic sched_read_ok;
  logic sched_fire;
  logic [LANE_CH_W-1:0] pick;

  always_comb begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      logic [1:0] state;
      straight_now[c] = seam_passed(LANE_CH_W'(c), ticket_r[c], next_sym_r[c]);
      gap_now[c] = seam_gap_r[c] && at_seam(LANE_CH_W'(c), ticket_r[c], next_sym_r[c]);
      state =
          ring_state(LANE_CH_W'(c), next_sym_r[c], (!straight_now[c] && !neg_r[c]) || gap_now[c]);
      cand_drop[c] = busy_r[c] && gap_r[c] >= MIN_GAP && state[1];
      cand_read[c] = busy_r[c] && gap_r[c] >= MIN_GAP && !state[1] && state[0];
    end
  end

  assign read_port_free = !i_write_busy && !handoff;
  assign o_uw_grant = i_uw_req && read_port_free && (prefer_uw_r || cand_read == '0);
  assign sched_read_ok = read_port_free && !o_uw_grant;
  assign eligible = (handoff || o_uw_grant) ? '0 : (cand_drop | (sched_read_ok ? cand_read : '0));

  // round robin from rr_r
  always_comb begin
    pick = rr_r;
    sched_fire = 1'b0;
    for (int k = LANE_CHANNELS - 1; k >= 0; k--) begin
      logic [LANE_CH_W-1:0] ch;
      ch = rr_r + LANE_CH_W'(k);
      if (eligible[ch]) begin
        pick = ch;
        sched_fire = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  rd_tag_t issue_tag;
  logic [LANE_CH_W-1:0] issue_ch;

  always_comb begin
    issue_tag = '0;
    o_rd_en = 1'b0;
    o_rd_carrier = i_uw_carrier;
    o_rd_sym = i_uw_sym;
    issue_ch = pick;
    if (handoff) begin
      issue_ch = res_ch;
      issue_tag.valid = 1'b1;
      issue_tag.lane_ch = res_ch;
      issue_tag.straight = res_straight && !res_gap;
      issue_tag.seam_gap = res_gap;
      issue_tag.neg = res_neg;
      issue_tag.mu = mu_of(i_res.hdr.timing);
      issue_tag.out.carrier = i_res.hdr.desc.carrier;
      issue_tag.out.first = 1'b1;
      issue_tag.out.last = res_drop || res_index == i_res.hdr.desc.length_m1;
      issue_tag.out.dropped = res_drop;
      issue_tag.out.index = res_index;
      o_rd_en = !res_drop;
      o_rd_carrier = res_ch;
      o_rd_sym = i_res.first_sym;
    end else if (sched_fire) begin
      issue_tag.valid = 1'b1;
      issue_tag.lane_ch = pick;
      issue_tag.straight = straight_now[pick] && !gap_now[pick];
      issue_tag.seam_gap = gap_now[pick];
      issue_tag.neg = neg_r[pick];
      issue_tag.mu = mu_r[pick];
      issue_tag.out.carrier = carrier_r[pick];
      issue_tag.out.first = 1'b0;
      issue_tag.out.last = cand_drop[pick] || index_r[pick] == last_index_r[pick];
      issue_tag.out.dropped = cand_drop[pick];
      issue_tag.out.index = index_r[pick];
      o_rd_en = !cand_drop[pick];
      o_rd_carrier = pick;
      o_rd_sym = next_sym_r[pick];
    end else if (o_uw_grant) begin
      issue_tag.valid = 1'b1;
      issue_tag.uw = 1'b1;
      o_rd_en = 1'b1;
    end
  end

  // CONTEXT UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      rr_r <= '0;
      prefer_uw_r <= 1'b0;
      hdr_pending_r <= 1'b0;
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        gap_r[c] <= MIN_GAP;
        seam_valid_r[c][0] <= 1'b0;
        seam_valid_r[c][1] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        if (gap_r[c] < MIN_GAP) gap_r[c] <= gap_r[c] + 1'b1;
      end
      if (o_uw_grant) prefer_uw_r <= 1'b0;
      if (sched_fire && !cand_drop[pick]) prefer_uw_r <= 1'b1;
      if (handoff) begin
        gap_r[res_ch]  <= GAP_W'(1);
        busy_r[res_ch] <= !issue_tag.out.last;
        hdr_pending_r  <= 1'b1;
      end else if (sched_fire) begin
        gap_r[pick] <= GAP_W'(1);
        rr_r <= pick + 1'b1;
        if (issue_tag.out.last) busy_r[pick] <= 1'b0;
      end
      if (o_sym.valid && o_sym.first) hdr_pending_r <= 1'b0;
      if (i_seam_valid) begin
        seam_valid_r[i_seam_carrier][i_seam_ticket[0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (handoff) begin
      carrier_r[res_ch] <= i_res.hdr.desc.carrier;
      ticket_r[res_ch] <= i_res.hdr.desc.seq;
      next_sym_r[res_ch] <= i_res.first_sym + 1'b1;
      index_r[res_ch] <= res_index + 1'b1;
      last_index_r[res_ch] <= i_res.hdr.desc.length_m1;
      mu_r[res_ch] <= issue_tag.mu;
      neg_r[res_ch] <= res_neg;
      seam_gap_r[res_ch] <= res_in_gap;
      hist_r[res_ch] <= i_res.hist;
    end else if (sched_fire) begin
      next_sym_r[pick] <= next_sym_r[pick] + 1'b1;
      index_r[pick] <= index_r[pick] + 1'b1;
    end
    if (ret_tag.valid && !ret_tag.uw && !ret_tag.out.dropped) begin
      hist_r[ret_tag.lane_ch] <= i_rd_data.first;
    end
    if (i_seam_valid) begin
      seam_ticket_r[i_seam_carrier][i_seam_ticket[0]] <= i_seam_ticket;
      seam_sym_r[i_seam_carrier][i_seam_ticket[0]] <= i_seam_sym;
    end
  end

  // ---------------------------------------------------------------------------
  // RETURN AND INTERPOLATION
  // ---------------------------------------------------------------------------
  logic [1:0] tag_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[0], issue_tag.valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_tag.valid) begin
      tag_r[0] <= issue_tag;
    end
    if (tag_valid_r[0]) begin
      tag_r[1] <= tag_r[0];
    end
  end

  always_comb begin
    ret_tag = tag_r[1];
    ret_tag.valid = tag_valid_r[1];
  end
  assign o_uw_rd_valid = ret_tag.valid && ret_tag.uw;

  logic interp_valid;
  cplx_t [3:0] interp_x;
  ring_sym_t previous;

  assign interp_valid = ret_tag.valid && !ret_tag.uw;
  assign previous = hist_r[ret_tag.lane_ch];

  always_comb begin
    if (ret_tag.out.dropped) begin
      interp_x = '0;
    end else if (ret_tag.seam_gap) begin
      interp_x = {i_rd_data.second.mid, i_rd_data.second.on, i_rd_data.first.mid, previous.mid};
    end else if (ret_tag.neg && !ret_tag.straight) begin
      interp_x = {i_rd_data.first.mid, i_rd_data.first.on, previous.mid, previous.on};
    end else begin
      interp_x = {i_rd_data.second.on, i_rd_data.first.mid, i_rd_data.first.on, previous.mid};
    end
  end

  out_tag_t out_tag;
  cplx_t out_data;
  logic out_valid;

  cplx_t unused_slope;

  sd_est_cubic #(
      .TAG_W($bits(out_tag_t)),
      .SLOPE(1'b0)
  ) u_interp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (interp_valid),
      .i_bypass(ret_tag.straight || ret_tag.out.dropped),
      .i_seam  (ret_tag.seam_gap && !ret_tag.out.dropped),
      .i_x     (interp_x),
      .i_mu    (ret_tag.mu),
      .i_tag   (ret_tag.out),
      .o_valid (out_valid),
      .o_y     (out_data),
      .o_slope (unused_slope),
      .o_tag   (out_tag)
  );

  always_comb begin
    o_sym = '0;
    o_sym.valid = out_valid;
    o_sym.carrier = out_tag.carrier;
    o_sym.first = out_tag.first;
    o_sym.last = out_tag.last;
    o_sym.dropped = out_tag.dropped;
    o_sym.index = out_tag.index;
    o_sym.data = out_tag.dropped ? '0 : out_data;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [LANE_CHANNELS-1:0] open_burst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_burst_r <= '0;
    end else if (o_sym.valid) begin
      open_burst_r[o_sym.carrier[LANE_CH_W-1:0]] <= !o_sym.last;
    end
  end

  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sym.valid && o_sym.first |-> !open_burst_r[o_sym.carrier[LANE_CH_W-1:0]])
  else $error("first symbol while a burst of the carrier is open");

  a_symbol_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sym.valid && !o_sym.first |-> open_burst_r[o_sym.carrier[LANE_CH_W-1:0]])
  else $error("symbol outside a burst");

  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_tag.valid && !issue_tag.uw |-> gap_r[issue_ch] >= MIN_GAP)
  else $error("two symbols of one carrier closer than the tracker latency");

  a_read_not_overwritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en && !issue_tag.uw |-> $signed(
      i_wsym[o_rd_carrier] - o_rd_sym
  ) < $signed(
      SYM_W'(RING_SYMBOLS)
  ))
  else $error("ring read of an overwritten symbol");

  a_read_not_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> !i_write_busy)
  else $error("ring read in a write cycle");

  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {handoff, sched_fire, o_uw_grant}
  ))
  else $error("more than one ring request");

  a_gap_after_negative_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_tag.valid && issue_tag.seam_gap |-> issue_tag.neg && !issue_tag.straight)
  else $error("seam symbol interpolated across a step that was not negative");

  a_uw_grant_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_uw_grant |-> !sched_fire && !handoff)
  else $error("UW read granted together with a readout read");

  a_seam_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seam_valid && busy_r[i_seam_carrier] &&
      ticket_r[i_seam_carrier][0] == i_seam_ticket[0] |->
      ticket_r[i_seam_carrier] == i_seam_ticket)
  else $error("seam of a later burst overwrites the seam of a burst in readout");

  // sd_trk relies on this spacing for its header FIFO, sd_map for the held header
  logic [9:0] recent_first_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) recent_first_r <= '0;
    else recent_first_r <= {recent_first_r[8:0], o_sym.valid && o_sym.first};
  end

  a_first_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sym.valid && o_sym.first |-> recent_first_r == '0)
  else $error("first items closer than 11 clocks");

  a_release_after_handoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_ready |-> hdr_pending_r && i_res_valid)
  else $error("estimate released without its handoff");

  a_header_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) handoff |-> !hdr_pending_r)
  else $error("header overwritten previous its first symbol left");
`endif

endmodule
