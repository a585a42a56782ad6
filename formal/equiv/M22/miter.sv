// Miter of sd_mf_loop and its M22 mutant (reset value of mark_cold_r), with the state correspondence that induction needs.
module miter
  import sd_pkg::*;
  import sd_mf_pkg::*;
(
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input fir_item_t                                     i_fir,
    input logic       [LANE_CHANNELS-1:0]                i_active,
    input logic       [LANE_CHANNELS-1:0][SYM_INC_W-1:0] i_sym_inc,
    input recip_t     [LANE_CHANNELS-1:0]                i_recip,
    input shift_t     [LANE_CHANNELS-1:0]                i_kp_shift,
    input shift_t     [LANE_CHANNELS-1:0]                i_ki_shift,
    input tcorr_t                                        i_tcorr,
    input done_item_t                                    i_done
);

  strobe_t gold_strobe;
  strobe_t gate_strobe;
  logic gold_late;
  logic gate_late;
  seq_t [LANE_CHANNELS-1:0] gold_ticket;
  seq_t [LANE_CHANNELS-1:0] gate_ticket;
  sym_num_t [LANE_CHANNELS-1:0] gold_next_sym;
  sym_num_t [LANE_CHANNELS-1:0] gate_next_sym;

  sd_mf_loop u_gold (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_fir      (i_fir),
      .i_active   (i_active),
      .i_sym_inc  (i_sym_inc),
      .i_recip    (i_recip),
      .i_kp_shift (i_kp_shift),
      .i_ki_shift (i_ki_shift),
      .i_tcorr    (i_tcorr),
      .i_done     (i_done),
      .o_strobe   (gold_strobe),
      .o_late_corr(gold_late),
      .o_ticket   (gold_ticket),
      .o_next_sym (gold_next_sym)
  );

  sd_mf_loop_mutant u_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_fir      (i_fir),
      .i_active   (i_active),
      .i_sym_inc  (i_sym_inc),
      .i_recip    (i_recip),
      .i_kp_shift (i_kp_shift),
      .i_ki_shift (i_ki_shift),
      .i_tcorr    (i_tcorr),
      .i_done     (i_done),
      .o_strobe   (gate_strobe),
      .o_late_corr(gate_late),
      .o_ticket   (gate_ticket),
      .o_next_sym (gate_next_sym)
  );

  // ---------------------------------------------------------------------------
  // STATE CORRESPONDENCE
  // ---------------------------------------------------------------------------
  // Every register but mark_cold_r is the same in both copies. mark_cold_r
  // agrees wherever run_r is set, which is all that the outputs can see.
  logic same;
  logic cold_agrees;
  logic cold_same;

  always_comb begin
    same = gold_strobe == gate_strobe && gold_late == gate_late && gold_ticket == gate_ticket
        && gold_next_sym == gate_next_sym;
    cold_agrees = 1'b1;
    cold_same = 1'b1;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      same = same && u_gold.run_r[c] == u_gate.run_r[c] && u_gold.next_on_r[c] == u_gate.next_on_r[c]
          && u_gold.next_sym_r[c] == u_gate.next_sym_r[c] && u_gold.state_r[c] == u_gate.state_r[c]
          && u_gold.mark_r[c] == u_gate.mark_r[c] && u_gold.epoch_r[c] == u_gate.epoch_r[c]
          && u_gold.level_count_r[c] == u_gate.level_count_r[c]
          && u_gold.level_ready_r[c] == u_gate.level_ready_r[c]
          && u_gold.pos_r[c] == u_gate.pos_r[c] && u_gold.inc_r[c] == u_gate.inc_r[c]
          && u_gold.kick_inc_r[c] == u_gate.kick_inc_r[c]
          && u_gold.kick_pend_r[c] == u_gate.kick_pend_r[c]
          && u_gold.step_high_r[c] == u_gate.step_high_r[c] && u_gold.integ_r[c] == u_gate.integ_r[c]
          && u_gold.level_exp_r[c] == u_gate.level_exp_r[c]
          && u_gold.level_mant_r[c] == u_gate.level_mant_r[c]
          && u_gold.ticket_r[c] == u_gate.ticket_r[c] && u_gold.end_r[c] == u_gate.end_r[c]
          && u_gold.prev_on_r[c] == u_gate.prev_on_r[c] && u_gold.mid_r[c] == u_gate.mid_r[c];
      for (int k = 0; k < FARROW_TAPS - 1; k++) begin
        same = same && u_gold.hist_r[c][k] == u_gate.hist_r[c][k];
      end
      cold_agrees = cold_agrees && (!u_gold.run_r[c] || u_gold.mark_cold_r[c] == u_gate.mark_cold_r[c]);
      cold_same = cold_same && u_gold.mark_cold_r[c] == u_gate.mark_cold_r[c];
    end
    for (int s = 0; s < 7; s++) begin
      same = same && u_gold.ted_valid_r[s] == u_gate.ted_valid_r[s]
          && u_gold.ted_ch_r[s] == u_gate.ted_ch_r[s] && u_gold.ted_epoch_r[s] == u_gate.ted_epoch_r[s]
          && u_gold.ted_kind_r[s] == u_gate.ted_kind_r[s];
    end
    for (int s = 0; s < 2; s++) begin
      same = same && u_gold.prop_r[s] == u_gate.prop_r[s];
    end
    same = same && u_gold.tcorr_r == u_gate.tcorr_r && u_gold.op_re_r == u_gate.op_re_r
        && u_gold.op_im_r == u_gate.op_im_r && u_gold.prod_re_r == u_gate.prod_re_r
        && u_gold.prod_im_r == u_gate.prod_im_r && u_gold.ted_r == u_gate.ted_r
        && u_gold.scaled_r == u_gate.scaled_r && u_gold.exp_amount_r == u_gate.exp_amount_r
        && u_gold.norm_err_r == u_gate.norm_err_r && u_gold.integ_new_r == u_gate.integ_new_r
        && u_gold.nco_valid_r == u_gate.nco_valid_r && u_gold.nco_meta_r == u_gate.nco_meta_r
        && u_gold.nco_oldest_r == u_gate.nco_oldest_r && u_gold.nco_over_r == u_gate.nco_over_r
        && u_gold.nco_far_r == u_gate.nco_far_r;
  end

  // Both copies power up in the same unknown state with reset asserted, and
  // only the reset value of mark_cold_r differs. The outputs are among the
  // compared registers.
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n && same && cold_same);
  end

  // Unconditional, so that the solver can use the equalities as substitutions
  always_comb begin
    assert (same);
    assert (cold_agrees);
  end

endmodule
