// Detection queue and the three estimator stages: timing, UW sums and post-processing.
module sd_est_calc
  import sd_pkg::*;
  import sd_est_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_det_valid,
    input  det_entry_t                      i_det,
    input  uw_entry_t   [   UW_ENTRIES-1:0] i_uw_table,
    input  sym_num_t    [LANE_CHANNELS-1:0] i_wsym,
    output logic                            o_rd_req,
    output logic        [    LANE_CH_W-1:0] o_rd_carrier,
    output sym_num_t                        o_rd_sym,
    input  logic                            i_rd_grant,
    input  logic                            i_rd_valid,
    input  ring_pair_t                      i_rd_data,
    output tcorr_t                          o_tcorr,
    output logic                            o_res_valid,
    output est_result_t                     o_res,
    input  logic                            i_res_ready,
    output logic        [      DET_PTR_W:0] o_queued
);

  import sd_est_lut::*;

  localparam int unsigned SUBS = EST_SUBS;
  localparam int unsigned WIDE_W = METRIC_W + 2;  // divider operands, 2 Cp and twice the remainder
  localparam logic signed [16:0] HALF_SYMBOL = 17'sd16384;

  // ---------------------------------------------------------------------------
  // DETECTION QUEUE
  // ---------------------------------------------------------------------------
  det_entry_t queue_r[DET_DEPTH];
  logic [DET_PTR_W:0] wr_ptr_r;
  logic [DET_PTR_W:0] rd_ptr_r;  // oldest entry, freed at handoff
  logic [DET_PTR_W:0] timing_ptr_r;  // next entry for the timing stage
  logic queue_full;

  assign o_queued   = wr_ptr_r - rd_ptr_r;
  assign queue_full = o_queued == (DET_PTR_W + 1)'(DET_DEPTH);

  always_ff @(posedge i_clk) begin
    if (i_det_valid && !queue_full) begin
      queue_r[wr_ptr_r[DET_PTR_W-1:0]] <= i_det;
    end
  end

  // Stage hand-over strobes
  logic a_start;
  logic p_start;

  // ---------------------------------------------------------------------------
  // TIMING STAGE
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    T_IDLE,
    T_DIVIDE,
    T_TABLE,
    T_DONE
  } t_state_e;

  t_state_e t_state_r;
  det_entry_t t_entry;
  logic [DET_PTR_W-1:0] t_slot_r;
  logic [WIDE_W-1:0] div_rem_r;
  logic [WIDE_W-1:0] div_den_r;
  logic [WIDE_W-1:0] side_sum_r;  // Ce + Cl
  logic [7:0] div_quot_r;
  logic [3:0] div_count_r;
  logic div_clamp_r;
  logic vertex_late_r;
  logic [13:0] offset_r;
  logic [6:0] t_len;
  sym_num_t t_u0_peak;

  // Handed to the UW stage
  logic tr_valid_r;
  logic [DET_PTR_W-1:0] tr_slot_r;
  sym_num_t tr_u0_r;
  logic signed [15:0] tr_tau_r;
  logic signed [15:0] tr_start_r;

  logic tcorr_valid_r;
  carrier_t tcorr_carrier_r;
  seq_t tcorr_ticket_r;
  logic signed [15:0] tcorr_step_r;
  sym_num_t tcorr_end_r;

  assign t_entry = queue_r[t_slot_r];

  assign o_tcorr.valid = tcorr_valid_r;
  assign o_tcorr.carrier = tcorr_carrier_r;
  assign o_tcorr.ticket = tcorr_ticket_r;
  assign o_tcorr.step = tcorr_step_r;
  assign o_tcorr.payload_end = tcorr_end_r;
  assign t_len = uw_symbols(t_entry.desc.uw_length);
  assign t_u0_peak = t_entry.peak_sym - sym_num_t'(t_len) + sym_num_t'(1);

  logic [WIDE_W-1:0] div_twice;
  assign div_twice = div_rem_r << 1;

  logic signed [16:0] t_position;
  assign t_position = (t_entry.peak_mid ? HALF_SYMBOL : 17'sd0) +
      (vertex_late_r ? signed'({3'b0, offset_r}) : -signed'({3'b0, offset_r}));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_state_r <= T_IDLE;
      timing_ptr_r <= '0;
      tr_valid_r <= 1'b0;
      tcorr_valid_r <= 1'b0;
    end else begin
      tcorr_valid_r <= 1'b0;
      case (t_state_r)
        T_IDLE: begin
          if (timing_ptr_r != wr_ptr_r && !tr_valid_r) begin
            t_state_r <= T_DIVIDE;
            t_slot_r <= timing_ptr_r[DET_PTR_W-1:0];
            timing_ptr_r <= timing_ptr_r + 1'b1;
          end
        end
        T_DIVIDE: begin
          if (div_count_r == 4'd8) t_state_r <= T_TABLE;
        end
        T_TABLE: t_state_r <= T_DONE;
        T_DONE: begin
          t_state_r <= T_IDLE;
          tr_valid_r <= 1'b1;
          tcorr_valid_r <= 1'b1;
        end
        default: t_state_r <= T_IDLE;
      endcase
      if (a_start) tr_valid_r <= 1'b0;
    end
  end

  // Parabola vertex |Cl - Ce| / (2 (2 Cp - Ce - Cl)) in half symbols, eight quotient bits.
  // Ce + Cl is added when the entry is taken, and the second half of the clamp
  // test runs beside the first quotient step, so every clock has one wide add.
  // The quotient is used only without the clamp, where the remainder stays
  // below the denominator and twice it fits in WIDE_W bits.
  logic [METRIC_W-1:0] next_early;
  logic [METRIC_W-1:0] next_late;
  assign next_early = queue_r[timing_ptr_r[DET_PTR_W-1:0]].metric_early;
  assign next_late  = queue_r[timing_ptr_r[DET_PTR_W-1:0]].metric_late;

  always_ff @(posedge i_clk) begin
    case (t_state_r)
      T_IDLE: begin
        if (timing_ptr_r != wr_ptr_r && !tr_valid_r) begin
          div_count_r <= '0;
          div_quot_r  <= '0;
          side_sum_r  <= WIDE_W'(next_early) + WIDE_W'(next_late);
        end
      end
      T_DIVIDE: begin
        if (div_count_r == 4'd0) begin
          logic [WIDE_W-1:0] early, peak, late;
          early = WIDE_W'(t_entry.metric_early);
          peak  = WIDE_W'(t_entry.metric_peak);
          late  = WIDE_W'(t_entry.metric_late);
          vertex_late_r <= late > early;
          div_rem_r <= late > early ? late - early : early - late;
          div_den_r <= (peak << 1) - side_sum_r;
          div_clamp_r <= (peak << 1) <= side_sum_r;
        end else begin
          if (div_count_r == 4'd1 && div_rem_r >= div_den_r) div_clamp_r <= 1'b1;
          if (div_twice >= div_den_r) begin
            div_rem_r  <= div_twice - div_den_r;
            div_quot_r <= {div_quot_r[6:0], 1'b1};
          end else begin
            div_rem_r  <= div_twice;
            div_quot_r <= {div_quot_r[6:0], 1'b0};
          end
        end
        div_count_r <= div_count_r + 1'b1;
      end
      T_TABLE: begin
        offset_r <= div_clamp_r ? timing_of_vertex(8'd128) :
            timing_of_vertex(8'((9'(div_quot_r) + 9'd1) >> 1));
      end
      T_DONE: begin
        sym_num_t u0;
        logic signed [15:0] tau;
        if (t_position > HALF_SYMBOL) begin
          u0  = t_u0_peak + 1'b1;
          tau = 16'(t_position - 17'sd32768);
        end else begin
          u0  = t_u0_peak;
          tau = 16'(t_position);
        end
        tr_slot_r <= t_slot_r;
        tr_u0_r <= u0;
        tr_tau_r <= tau;
        tr_start_r <= 16'((t_u0_peak - t_entry.open_sym - sym_num_t'(FILL_SYMBOLS) -
                           sym_num_t'(t_entry.aperture)) << 1) + 16'(t_entry.peak_mid);
        tcorr_carrier_r <= t_entry.desc.carrier;
        tcorr_ticket_r <= t_entry.desc.seq;
        tcorr_step_r <= tau;
        tcorr_end_r <= u0 + sym_num_t'(t_entry.desc.length_m1);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // UW STAGE
  // ---------------------------------------------------------------------------
  logic a_busy_r;
  logic a_done_r;
  logic [DET_PTR_W-1:0] a_slot_r;
  logic [LANE_CH_W-1:0] a_carrier_r;
  logic [UW_IDX_W-1:0] a_uw_r;
  sym_num_t a_u0_r;
  logic signed [15:0] a_tau_r;
  logic signed [15:0] a_start_off_r;
  logic [MU_W-1:0] a_mu_r;
  logic a_neg_r;
  logic [6:0] a_len_r;
  logic [5:0] a_req_count_r;  // pair reads issued
  logic [5:0] a_ret_count_r;  // pair reads returned
  logic a_req_last_r;
  logic a_ovf_r;
  sym_num_t a_pair_sym;
  logic a_pair_written;
  ring_sym_t a_prev_second_r;
  ring_pair_t a_cur_r;
  logic a_second_r;
  logic [5:0] a_second_k_r;
  ring_sym_t a_hist_r;

  // A finished UW stage holds its sums until post-processing copies them
  logic ar_valid_r;

  assign a_start = tr_valid_r && !a_busy_r && (!ar_valid_r || p_start);
  assign a_pair_sym = a_u0_r - 1'b1 + sym_num_t'({a_req_count_r, 1'b0});
  assign a_pair_written = $signed(i_wsym[a_carrier_r] - (a_pair_sym + 1'b1)) >= 0;
  assign o_rd_req = a_busy_r && !a_req_last_r && a_pair_written && a_req_count_r <= a_len_r[6:1];
  assign o_rd_carrier = a_carrier_r;
  assign o_rd_sym = a_pair_sym;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_busy_r <= 1'b0;
      a_req_last_r <= 1'b0;
      a_second_r <= 1'b0;
      ar_valid_r <= 1'b0;
    end else begin
      a_req_last_r <= o_rd_req && i_rd_grant;
      a_second_r   <= i_rd_valid && a_ret_count_r != 0;
      if (a_start) begin
        a_busy_r <= 1'b1;
      end else if (a_busy_r && a_done_r && !ar_valid_r) begin
        a_busy_r   <= 1'b0;
        ar_valid_r <= 1'b1;
      end
      if (p_start) ar_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_start) begin
      a_slot_r <= tr_slot_r;
      a_carrier_r <= queue_r[tr_slot_r].desc.carrier[LANE_CH_W-1:0];
      a_uw_r <= queue_r[tr_slot_r].uw_index;
      a_len_r <= uw_symbols(queue_r[tr_slot_r].desc.uw_length);
      a_u0_r <= tr_u0_r;
      a_tau_r <= tr_tau_r;
      a_start_off_r <= tr_start_r;
      a_mu_r <= mu_of(tr_tau_r);
      a_neg_r <= tr_tau_r < 0;
      a_req_count_r <= '0;
      a_ret_count_r <= '0;
      a_ovf_r <= 1'b0;
    end else if (a_busy_r) begin
      if (o_rd_req && i_rd_grant) begin
        a_req_count_r <= a_req_count_r + 1'b1;
        if ($signed(i_wsym[a_carrier_r] - a_pair_sym) >= $signed(SYM_W'(RING_SYMBOLS))) begin
          a_ovf_r <= 1'b1;
        end
      end
      if (i_rd_valid) begin
        a_ret_count_r <= a_ret_count_r + 1'b1;
        a_prev_second_r <= a_cur_r.second;
        a_cur_r <= i_rd_data;
        a_second_k_r <= 6'({a_ret_count_r, 1'b0} - 1'b1);
        if (a_ret_count_r == a_len_r[6:1]) a_hist_r <= i_rd_data.first;
      end
    end
  end

  // Two interpolations per returned pair: the symbol before the pair, then its first.
  logic uw_in_valid;
  cplx_t [3:0] uw_in_x;
  logic [5:0] uw_in_k;
  ring_sym_t sym_before;
  ring_sym_t sym_at;
  cplx_t on_after;

  always_comb begin
    if (a_second_r) begin
      sym_before = a_prev_second_r;
      sym_at = a_cur_r.first;
      on_after = a_cur_r.second.on;
      uw_in_k = a_second_k_r;
    end else begin
      sym_before = a_cur_r.first;
      sym_at = a_cur_r.second;
      on_after = i_rd_data.first.on;
      uw_in_k = 6'({a_ret_count_r, 1'b0} - 2'd2);
    end
    if (a_neg_r) begin
      uw_in_x = {sym_at.mid, sym_at.on, sym_before.mid, sym_before.on};
    end else begin
      uw_in_x = {on_after, sym_at.mid, sym_at.on, sym_before.mid};
    end
  end

  assign uw_in_valid = a_busy_r && ((i_rd_valid && a_ret_count_r != 0) || a_second_r);

  logic uw_z_valid;
  cplx_t uw_z;
  cplx_t uw_slope;
  logic [5:0] uw_z_k;

  sd_est_cubic #(
      .TAG_W(6),
      .SLOPE(1'b1)
  ) u_uw_interp (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (uw_in_valid),
      .i_bypass(1'b0),
      .i_seam  (1'b0),
      .i_x     (uw_in_x),
      .i_mu    (a_mu_r),
      .i_tag   (uw_in_k),
      .o_valid (uw_z_valid),
      .o_y     (uw_z),
      .o_slope (uw_slope),
      .o_tag   (uw_z_k)
  );

  // UW SUMS
  logic [2:0] acc_valid_r;
  logic [5:0] acc_k_r[3];
  acc_t d_re_r;
  acc_t d_im_r;
  logic [31:0] sq_re_r;
  logic [31:0] sq_im_r;
  logic [32:0] sq_sum_r;
  acc_t [SUBS-1:0] seg_re_r;
  acc_t [SUBS-1:0] seg_im_r;
  acc_t weighted_re_r;
  acc_t weighted_im_r;
  acc_t [SUBS-1:0] mom_re_r;  // sums of (2 (k mod 8) - 7) z conj(u)
  acc_t [SUBS-1:0] mom_im_r;
  logic [POW_W-1:0] pow_r;
  logic [1:0] uw_point;

  // Slope of the UW samples, for the timing term of the noise estimate
  acc_t e_re_r;
  acc_t e_im_r;
  logic signed [31:0] zs_re_r;
  logic signed [31:0] zs_im_r;
  logic [31:0] ss_re_r;
  logic [31:0] ss_im_r;
  logic signed [32:0] zs_sum_r;
  logic [32:0] ss_sum_r;
  acc_t [SUBS-1:0] slope_re_r;  // sums of slope conj(u) over 8 symbols
  acc_t [SUBS-1:0] slope_im_r;
  acc_t weighted_e_re_r;
  acc_t weighted_e_im_r;
  acc_t [SUBS-1:0] slope_mom_re_r;  // sums of (2 (k mod 8) - 7) slope conj(u)
  acc_t [SUBS-1:0] slope_mom_im_r;
  logic signed [POW_W:0] zs_r;  // sum of Re(z conj(slope))
  logic [POW_W-1:0] ss_r;  // sum of abs(slope)^2

  assign uw_point = i_uw_table[a_uw_r].symbols[2*uw_z_k+:2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_valid_r <= '0;
      a_done_r <= 1'b0;
    end else begin
      acc_valid_r <= {acc_valid_r[1:0], uw_z_valid};
      if (a_start) a_done_r <= 1'b0;
      else if (acc_valid_r[2] && acc_k_r[2] == 6'(a_len_r - 1'b1)) a_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    // z conj(u) by additions, |z|^2
    if (uw_z_valid) begin
      acc_t zr, zi;
      zr = ACC_W'(uw_z.re);
      zi = ACC_W'(uw_z.im);
      d_re_r <= (uw_point[0] ? -zr : zr) + (uw_point[1] ? -zi : zi);
      d_im_r <= (uw_point[0] ? -zi : zi) - (uw_point[1] ? -zr : zr);
      sq_re_r <= 32'(uw_z.re * uw_z.re);
      sq_im_r <= 32'(uw_z.im * uw_z.im);
      acc_k_r[0] <= uw_z_k;
    end
    if (uw_z_valid) begin
      acc_t sr, si;
      sr = ACC_W'(uw_slope.re);
      si = ACC_W'(uw_slope.im);
      e_re_r  <= (uw_point[0] ? -sr : sr) + (uw_point[1] ? -si : si);
      e_im_r  <= (uw_point[0] ? -si : si) - (uw_point[1] ? -sr : sr);
      zs_re_r <= 32'(uw_z.re * uw_slope.re);
      zs_im_r <= 32'(uw_z.im * uw_slope.im);
      ss_re_r <= 32'(uw_slope.re * uw_slope.re);
      ss_im_r <= 32'(uw_slope.im * uw_slope.im);
    end
    if (acc_valid_r[0]) begin
      slope_re_r[acc_k_r[0][5:3]] <= slope_re_r[acc_k_r[0][5:3]] + e_re_r;
      slope_im_r[acc_k_r[0][5:3]] <= slope_im_r[acc_k_r[0][5:3]] + e_im_r;
      weighted_e_re_r <= ACC_W'(signed'({1'b0, acc_k_r[0][2:0], 1'b0}) - 5'sd7) * e_re_r;
      weighted_e_im_r <= ACC_W'(signed'({1'b0, acc_k_r[0][2:0], 1'b0}) - 5'sd7) * e_im_r;
      zs_sum_r <= 33'(zs_re_r) + 33'(zs_im_r);
      ss_sum_r <= 33'(ss_re_r) + 33'(ss_im_r);
    end
    if (acc_valid_r[1]) begin
      zs_r <= zs_r + (POW_W + 1)'(zs_sum_r);
      ss_r <= ss_r + POW_W'(ss_sum_r);
      slope_mom_re_r[acc_k_r[1][5:3]] <= slope_mom_re_r[acc_k_r[1][5:3]] + weighted_e_re_r;
      slope_mom_im_r[acc_k_r[1][5:3]] <= slope_mom_im_r[acc_k_r[1][5:3]] + weighted_e_im_r;
    end
    if (acc_valid_r[0]) begin
      seg_re_r[acc_k_r[0][5:3]] <= seg_re_r[acc_k_r[0][5:3]] + d_re_r;
      seg_im_r[acc_k_r[0][5:3]] <= seg_im_r[acc_k_r[0][5:3]] + d_im_r;
      sq_sum_r <= sq_re_r + sq_im_r;
      acc_k_r[1] <= acc_k_r[0];
    end
    if (acc_valid_r[0]) begin
      acc_t weight;
      weight = ACC_W'(signed'({1'b0, acc_k_r[0][2:0], 1'b0}) - 5'sd7);
      weighted_re_r <= weight * d_re_r;
      weighted_im_r <= weight * d_im_r;
    end
    if (acc_valid_r[1]) begin
      pow_r <= pow_r + POW_W'(sq_sum_r);
      mom_re_r[acc_k_r[1][5:3]] <= mom_re_r[acc_k_r[1][5:3]] + weighted_re_r;
      mom_im_r[acc_k_r[1][5:3]] <= mom_im_r[acc_k_r[1][5:3]] + weighted_im_r;
      acc_k_r[2] <= acc_k_r[1];
    end
    if (a_start) begin
      for (int j = 0; j < SUBS; j++) begin
        seg_re_r[j] <= '0;
        seg_im_r[j] <= '0;
        mom_re_r[j] <= '0;
        mom_im_r[j] <= '0;
        slope_re_r[j] <= '0;
        slope_im_r[j] <= '0;
        slope_mom_re_r[j] <= '0;
        slope_mom_im_r[j] <= '0;
      end
      pow_r <= '0;
      zs_r  <= '0;
      ss_r  <= '0;
    end
  end


  // ---------------------------------------------------------------------------
  // POST-PROCESSING
  // ---------------------------------------------------------------------------
  logic [DET_PTR_W-1:0] p_slot;
  logic pr_valid;

  sd_est_post u_post (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (ar_valid_r),
      .o_start       (p_start),
      .i_slot        (a_slot_r),
      .o_slot        (p_slot),
      .i_entry       (queue_r[p_slot]),
      .i_len         (a_len_r),
      .i_seg_re      (seg_re_r),
      .i_seg_im      (seg_im_r),
      .i_mom_re      (mom_re_r),
      .i_mom_im      (mom_im_r),
      .i_pow         (pow_r),
      .i_slope_re    (slope_re_r),
      .i_slope_im    (slope_im_r),
      .i_slope_mom_re(slope_mom_re_r),
      .i_slope_mom_im(slope_mom_im_r),
      .i_zs          (zs_r),
      .i_ss          (ss_r),
      .i_tau         (a_tau_r),
      .i_start_offset(a_start_off_r),
      .i_u0          (a_u0_r),
      .i_overwritten (a_ovf_r),
      .i_hist        (a_hist_r),
      .o_res_valid   (pr_valid),
      .o_res         (o_res),
      .i_res_ready   (i_res_ready)
  );

  assign o_res_valid = pr_valid;

  // Detection fields that only the header copies
  logic unused_entry;
  assign unused_entry = ^t_entry;

  // QUEUE POINTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (i_det_valid && !queue_full) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (pr_valid && i_res_ready) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_det_valid |-> !queue_full)
  else $error("detection queue overflow");

  a_queue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_queued <= (DET_PTR_W + 1)'(DET_DEPTH)) &&
      ((timing_ptr_r - rd_ptr_r) <= o_queued))
  else $error("detection queue pointers out of order");

  a_correction_after_timing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t_state_r == T_DONE |=> tcorr_valid_r)
  else $error("timed detection without a correction");

  a_one_correction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tcorr_valid_r |-> tr_valid_r && t_state_r == T_IDLE)
  else $error("correction without a timed detection");

  a_read_pace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |=> !i_rd_valid)
  else $error("UW reads returned on consecutive clocks");

  a_uw_overwrite_reported :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_req && i_rd_grant && $signed(
      i_wsym[a_carrier_r] - a_pair_sym
  ) >= $signed(
      SYM_W'(RING_SYMBOLS)
  ) |=> a_ovf_r)
  else $error("UW read of an overwritten symbol not reported");

  a_sums_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_valid_r && !p_start |=> ar_valid_r && !a_busy_r && $stable(seg_re_r) && $stable(seg_im_r)
      && $stable(mom_re_r) && $stable(mom_im_r) && $stable(pow_r) && $stable(a_hist_r)
      && $stable(slope_re_r) && $stable(slope_im_r) && $stable(slope_mom_re_r)
      && $stable(slope_mom_im_r) && $stable(zs_r) && $stable(ss_r))
  else $error("UW sums changed before post-processing took them");

  a_grant_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_req)
  else $error("UW read granted without a request");
`endif

endmodule
