// Time base, superframe timer, bank decisions and the plan switch.
module sd_btp_frame
  import sd_pkg::*;
  import sd_btp_pkg::*;
#(
    parameter int unsigned LEAD = BANK_LEAD
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_run,
    input  logic                   i_sf_ext,
    input  logic     [       31:0] i_sf_len,
    input  logic     [       31:0] i_sf_delay,
    input  logic                   i_sf_strobe,
    input  logic                   i_switch_req,
    output time_t                  o_time,
    output time_t                  o_time_ahead,
    output logic                   o_decide,
    output logic     [   SF_W-1:0] o_dec_sf,
    output sf_info_t [SF_TAGS-1:0] o_sf_table,
    output logic     [   SF_W-1:0] o_sf_count,
    output logic                   o_bank,
    output logic                   o_switch_pending,
    output logic                   o_plan_switched,
    output logic                   o_strobe_error
);

  localparam int unsigned LEAD_W = $clog2(LEAD) + 1;
  localparam logic [31:0] LEAD_32 = LEAD;

  // ---------------------------------------------------------------------------
  // TIME BASE
  // ---------------------------------------------------------------------------
  // A second count runs two clocks ahead for the due test of the slots.
  time_t time_r;
  time_t time_load;
  time_t ahead_r;

  assign time_load = i_rst_n ? time_r + 1'b1 : '0;

  always_ff @(posedge i_clk) begin
    time_r  <= time_load;
    ahead_r <= i_rst_n ? ahead_r + 1'b1 : TIME_W'(2);
  end

  assign o_time_ahead = ahead_r;

  assign o_time = time_r;

  // ---------------------------------------------------------------------------
  // SETTINGS
  // ---------------------------------------------------------------------------
  // Lengths below the lead act as the lead, so only one superframe is ever
  // decided and not yet started. Both are registered with the values derived
  // from them, so they are read two clocks before a decision or strobe uses
  // them.
  localparam int unsigned OFFSET_W = 33;

  logic [31:0] len_m1_r;
  logic [31:0] wait_m1_r;  // SF_DELAY - LEAD - 1
  logic wait_none_r;  // SF_DELAY at or below the lead
  logic [OFFSET_W-1:0] delay_r;
  logic [OFFSET_W-1:0] lead_len_r;

  always_ff @(posedge i_clk) begin
    len_m1_r <= (i_sf_len < LEAD_32) ? LEAD_32 - 1'b1 : i_sf_len - 1'b1;
    wait_m1_r <= i_sf_delay - (LEAD_32 + 1'b1);
    wait_none_r <= i_sf_delay <= LEAD_32;
    delay_r <= (i_sf_delay < LEAD_32) ? OFFSET_W'(LEAD) : OFFSET_W'(i_sf_delay);
    lead_len_r <= (i_sf_len < LEAD_32) ? OFFSET_W'(2 * LEAD) : OFFSET_W'(i_sf_len) + OFFSET_W'(LEAD);
  end

  // start instants: strobe plus delay, decision plus lead, and the start of
  // the superframe after the decided one
  time_t strobe_start;
  time_t lead_start;
  time_t next_start;

  sd_btp_time_add #(
      .OFFSET_W(OFFSET_W)
  ) u_strobe_start (
      .i_clk      (i_clk),
      .i_time_high(time_r[TIME_W-1:TIME_W/2]),
      .i_load_low (time_load[TIME_W/2-1:0]),
      .i_offset   (delay_r),
      .o_sum      (strobe_start)
  );

  sd_btp_time_add #(
      .OFFSET_W(OFFSET_W)
  ) u_lead_start (
      .i_clk      (i_clk),
      .i_time_high(time_r[TIME_W-1:TIME_W/2]),
      .i_load_low (time_load[TIME_W/2-1:0]),
      .i_offset   (OFFSET_W'(LEAD)),
      .o_sum      (lead_start)
  );

  sd_btp_time_add #(
      .OFFSET_W(OFFSET_W)
  ) u_next_start (
      .i_clk      (i_clk),
      .i_time_high(time_r[TIME_W-1:TIME_W/2]),
      .i_load_low (time_load[TIME_W/2-1:0]),
      .i_offset   (lead_len_r),
      .o_sum      (next_start)
  );

  // ---------------------------------------------------------------------------
  // SUPERFRAME TIMER
  // ---------------------------------------------------------------------------
  logic run_r;
  logic lead_r;  // a decided superframe waits for its start
  logic [LEAD_W-1:0] lead_count_r;
  logic gap_r;  // internal mode, counting to the next decision
  logic [31:0] gap_count_r;
  logic announced_r;  // external mode, announced superframe not started
  logic wait_r;  // external mode, announced and not yet decided
  logic [31:0] wait_count_r;
  logic [SF_W-1:0] dec_sf_r;
  logic dec_bank_r;
  logic [SF_W-1:0] cur_sf_r;
  logic cur_bank_r;
  logic pending_r;
  logic switched_r;
  logic strobe_error_r;
  sf_info_t [SF_TAGS-1:0] table_r;

  logic run_rise;
  logic start_now;
  logic strobe_ok;
  logic strobe_bad;
  logic decide_int;
  logic decide_ext;
  logic decide;
  logic [SF_W-1:0] dec_k;
  logic [SF_TAG_W-1:0] tag_k;
  logic [SF_TAG_W-1:0] tag_k1;
  logic bank_k;
  logic switch_now;
  logic idle_switch;

  assign run_rise = i_run && !run_r;
  // The superframe registers load in the clock before the start instant, so
  // the count and bank show the new superframe from the start clock on.
  assign start_now = i_run && lead_r && lead_count_r == LEAD_W'(1);
  assign strobe_ok = i_run && i_sf_ext && i_sf_strobe && !announced_r;
  assign strobe_bad = i_run && i_sf_ext && i_sf_strobe && announced_r;
  assign decide_int = i_run && !i_sf_ext && (run_rise || (gap_r && gap_count_r == '0));
  assign decide_ext = i_run && i_sf_ext && ((wait_r && wait_count_r == '0) || (strobe_ok && wait_none_r));
  assign decide = decide_int || decide_ext;
  assign dec_k = run_rise ? '0 : dec_sf_r + 1'b1;
  assign tag_k = dec_k[SF_TAG_W-1:0];
  assign tag_k1 = tag_k + 1'b1;

  // A request seen before the decision clock flips the bank of the decided
  // superframe, unless that flip is already decided and waiting.
  assign bank_k = (pending_r && dec_bank_r == cur_bank_r) ? !dec_bank_r : dec_bank_r;
  assign switch_now = start_now && dec_bank_r != cur_bank_r;
  assign idle_switch = !i_run && pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      lead_r <= 1'b0;
      lead_count_r <= '0;
      gap_r <= 1'b0;
      gap_count_r <= '0;
      announced_r <= 1'b0;
      wait_r <= 1'b0;
      wait_count_r <= '0;
      dec_sf_r <= '1;
      dec_bank_r <= 1'b0;
      cur_sf_r <= '0;
      cur_bank_r <= 1'b0;
      pending_r <= 1'b0;
      switched_r <= 1'b0;
      strobe_error_r <= 1'b0;
      for (int t = 0; t < SF_TAGS; t++) begin
        table_r[t] <= '0;
      end
    end else begin
      run_r <= i_run;
      switched_r <= switch_now || idle_switch;
      strobe_error_r <= strobe_bad;

      // counters
      if (lead_count_r != '0) begin
        lead_count_r <= lead_count_r - 1'b1;
      end
      if (gap_count_r != '0) begin
        gap_count_r <= gap_count_r - 1'b1;
      end
      if (wait_count_r != '0) begin
        wait_count_r <= wait_count_r - 1'b1;
      end

      // A request while one is pending is void. The clearing below wins in
      // the clock before the switch, and a request in the switch clock is
      // dropped here.
      if (i_switch_req && !switched_r) begin
        pending_r <= 1'b1;
      end

      if (!i_run) begin
        lead_r <= 1'b0;
        gap_r <= 1'b0;
        announced_r <= 1'b0;
        wait_r <= 1'b0;
        for (int t = 0; t < SF_TAGS; t++) begin
          table_r[t].known <= 1'b0;
        end
        if (idle_switch) begin
          cur_bank_r <= !cur_bank_r;
          dec_bank_r <= !cur_bank_r;
          pending_r  <= 1'b0;
        end else begin
          dec_bank_r <= cur_bank_r;
        end
      end else begin
        if (run_rise) begin
          dec_sf_r <= '1;
          cur_sf_r <= '1;
          for (int t = 0; t < SF_TAGS; t++) begin
            table_r[t].known <= 1'b0;
          end
        end

        // superframe start
        if (start_now) begin
          lead_r <= 1'b0;
          announced_r <= 1'b0;
          cur_sf_r <= dec_sf_r;
          cur_bank_r <= dec_bank_r;
          if (switch_now) begin
            pending_r <= 1'b0;
          end
        end

        // external announcement
        if (strobe_ok) begin
          announced_r <= 1'b1;
          table_r[tag_k].start <= strobe_start;
          table_r[tag_k].known <= 1'b1;
          if (!wait_none_r) begin
            wait_r <= 1'b1;
            wait_count_r <= wait_m1_r;
          end
        end

        // bank decision
        if (decide) begin
          lead_r <= 1'b1;
          lead_count_r <= LEAD_W'(LEAD - 1);
          dec_sf_r <= dec_k;
          dec_bank_r <= bank_k;
          wait_r <= 1'b0;
          table_r[tag_k].start <= lead_start;
          table_r[tag_k].known <= 1'b1;
          table_r[tag_k].bank <= bank_k;
          table_r[tag_k1].known <= 1'b0;
          if (decide_int) begin
            gap_r <= 1'b1;
            gap_count_r <= len_m1_r;
            table_r[tag_k1].start <= next_start;
            table_r[tag_k1].known <= 1'b1;
          end
        end
      end
    end
  end

  assign o_decide = decide;
  assign o_dec_sf = dec_sf_r;
  assign o_sf_table = table_r;
  assign o_sf_count = cur_sf_r;
  assign o_bank = cur_bank_r;
  assign o_switch_pending = pending_r;
  assign o_plan_switched = switched_r;
  assign o_strobe_error = strobe_error_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // the second count stays two clocks ahead
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_r == time_r + TIME_W'(2));

  // one superframe at most between decision and start
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |-> !lead_r);

  // a start follows its decision by exactly the lead
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) decide |-> ##(LEAD - 1) start_now);

  logic bank_q_r;
  logic switch_q_r;

  // history of the previous clock, reset with the bank so that a reset of a
  // single clock leaves no stale copy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_q_r   <= 1'b0;
      switch_q_r <= 1'b0;
    end else begin
      bank_q_r   <= cur_bank_r;
      switch_q_r <= switch_now || idle_switch;
    end
  end

  // the active bank only changes at a switch
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cur_bank_r != bank_q_r |-> switch_q_r);

  // the decided bank differs from the active one only for a pending request
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_bank_r != cur_bank_r |-> pending_r);

  // a pending request stays until its switch
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && !(switch_now || idle_switch) |=> pending_r);

  // a request in the switch clock starts no new pending span, so each span
  // ends in one switch
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (switch_now || idle_switch) |=> !pending_r ##1 !pending_r);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      pending_r
  ) |-> $past(
      i_switch_req && !switched_r
  ));
`endif

endmodule
