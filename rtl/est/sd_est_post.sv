// Post-processing of the UW sums: frequency, phase, amplitude, noise and scales.
module sd_est_post
  import sd_pkg::*;
  import sd_est_pkg::*;
  import sd_est_post_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    output logic                        o_start,
    input  logic        [DET_PTR_W-1:0] i_slot,
    output logic        [DET_PTR_W-1:0] o_slot,
    input  det_entry_t                  i_entry,
    input  logic        [          6:0] i_len,
    input  acc_t        [ EST_SUBS-1:0] i_seg_re,
    input  acc_t        [ EST_SUBS-1:0] i_seg_im,
    input  acc_t        [ EST_SUBS-1:0] i_mom_re,
    input  acc_t        [ EST_SUBS-1:0] i_mom_im,
    input  logic        [    POW_W-1:0] i_pow,
    input  acc_t        [ EST_SUBS-1:0] i_slope_re,
    input  acc_t        [ EST_SUBS-1:0] i_slope_im,
    input  acc_t        [ EST_SUBS-1:0] i_slope_mom_re,
    input  acc_t        [ EST_SUBS-1:0] i_slope_mom_im,
    input  logic signed [      POW_W:0] i_zs,
    input  logic        [    POW_W-1:0] i_ss,
    input  logic signed [         15:0] i_tau,
    input  logic signed [         15:0] i_start_offset,
    input  sym_num_t                    i_u0,
    input  logic                        i_overwritten,
    input  ring_sym_t                   i_hist,
    output logic                        o_res_valid,
    output est_result_t                 o_res,
    input  logic                        i_res_ready
);

  // shared multiplier ports
  localparam int unsigned MUL_PORTS = 4;
  localparam int unsigned PORT_FREQUENCY = 0;
  localparam int unsigned PORT_ROTATION = 1;
  localparam int unsigned PORT_AMPLITUDE = 2;
  localparam int unsigned PORT_SCALE = 3;

  typedef enum logic [1:0] {
    P_IDLE,
    P_STEPS,
    P_DONE
  } p_state_e;

  p_state_e p_state_r;
  logic p_start;
  logic block_busy_d;
  logic [DET_PTR_W-1:0] p_slot_r;
  det_entry_t p_entry;
  logic [6:0] p_len_r;
  logic [POW_W-1:0] p_pow_r;
  logic signed [POW_W:0] p_zs_r;
  logic [POW_W-1:0] p_ss_r;

  // Values passed through post-processing unchanged
  logic signed [15:0] ar_tau_keep_r;
  logic signed [15:0] ar_start_keep_r;
  sym_num_t ar_u0_keep_r;
  logic ar_ovf_keep_r;
  ring_sym_t ar_hist_keep_r;

  // Result handed to the readout
  logic pr_valid_r;
  est_result_t pr_res_r;

  assign p_start = p_state_r == P_IDLE && i_valid;
  assign p_entry = i_entry;

  // Step handshakes, each done starts the next step
  logic frequency_busy, frequency_done;
  logic rotation_busy, rotation_done;
  logic amplitude_busy, amplitude_done;
  logic noise_busy, noise_done;
  logic scale_busy, scale_done;

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r  <= P_IDLE;
      pr_valid_r <= 1'b0;
    end else begin
      case (p_state_r)
        P_IDLE:  if (p_start) p_state_r <= P_STEPS;
        P_STEPS: if (scale_done) p_state_r <= P_DONE;
        P_DONE: begin
          if (!pr_valid_r) begin
            p_state_r  <= P_IDLE;
            pr_valid_r <= 1'b1;
          end
        end
        default: p_state_r <= P_IDLE;
      endcase
      if (i_res_ready) pr_valid_r <= 1'b0;
    end
  end

  // The block arrays take new sums only while post-processing is idle
  assign block_busy_d = p_start || (p_state_r != P_IDLE && !(p_state_r == P_DONE && !pr_valid_r));

  always_ff @(posedge i_clk) begin
    if (p_start) begin
      p_slot_r <= i_slot;
      p_len_r <= i_len;
      p_pow_r <= i_pow;
      p_zs_r <= i_zs;
      p_ss_r <= i_ss;
      ar_tau_keep_r <= i_tau;
      ar_start_keep_r <= i_start_offset;
      ar_u0_keep_r <= i_u0;
      ar_ovf_keep_r <= i_overwritten;
      ar_hist_keep_r <= i_hist;
    end
  end

  // ---------------------------------------------------------------------------
  // SHARED MULTIPLIER
  // ---------------------------------------------------------------------------
  logic [MUL_PORTS-1:0] mul_valid;
  operand_t [MUL_PORTS-1:0] mul_a;
  operand_t [MUL_PORTS-1:0] mul_b;
  product_t mul_product;

  sd_est_post_multiplier #(
      .PORTS(MUL_PORTS)
  ) u_multiplier (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (mul_valid),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_product(mul_product)
  );

  // ---------------------------------------------------------------------------
  // SHARED CORDIC
  // ---------------------------------------------------------------------------
  logic frequency_cordic_valid;
  cdata_t frequency_cordic_x, frequency_cordic_y;
  logic rotation_cordic_valid;
  logic rotation_cordic_vector;
  cdata_t rotation_cordic_x, rotation_cordic_y;
  angle_t rotation_cordic_angle;

  logic   cordic_valid_r;
  logic   cordic_vector_r;
  cdata_t cordic_x_r, cordic_y_r;
  angle_t cordic_angle_r;
  logic   cordic_out_valid;
  cdata_t cordic_out_x, cordic_out_y;
  angle_t cordic_out_angle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cordic_valid_r <= 1'b0;
    end else begin
      cordic_valid_r <= frequency_cordic_valid || rotation_cordic_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frequency_cordic_valid) begin
      cordic_vector_r <= 1'b1;
      cordic_x_r <= frequency_cordic_x;
      cordic_y_r <= frequency_cordic_y;
      cordic_angle_r <= '0;
    end else if (rotation_cordic_valid) begin
      cordic_vector_r <= rotation_cordic_vector;
      cordic_x_r <= rotation_cordic_x;
      cordic_y_r <= rotation_cordic_y;
      cordic_angle_r <= rotation_cordic_angle;
    end
  end

  sd_est_cordic #(
      .DATA_W (CORDIC_W),
      .ANGLE_W(ANGLE_W),
      .STAGES (16)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (cordic_valid_r),
      .i_vector(cordic_vector_r),
      .i_x     (cordic_x_r),
      .i_y     (cordic_y_r),
      .i_angle (cordic_angle_r),
      .o_valid (cordic_out_valid),
      .o_x     (cordic_out_x),
      .o_y     (cordic_out_y),
      .o_angle (cordic_out_angle)
  );

  // ---------------------------------------------------------------------------
  // STEPS
  // ---------------------------------------------------------------------------
  acc_t [EST_SUBS-1:0] block_seg_re, block_seg_im;
  angle_t omega;
  omega_pi_t omega_pi;
  logic [5:0] seg_shift;

  sd_est_post_frequency u_frequency (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (p_start),
      .o_busy        (frequency_busy),
      .o_done        (frequency_done),
      .i_len         (p_len_r),
      .i_seg_re      (block_seg_re),
      .i_seg_im      (block_seg_im),
      .o_mul_valid   (mul_valid[PORT_FREQUENCY]),
      .o_mul_a       (mul_a[PORT_FREQUENCY]),
      .o_mul_b       (mul_b[PORT_FREQUENCY]),
      .i_product     (mul_product),
      .o_cordic_valid(frequency_cordic_valid),
      .o_cordic_x    (frequency_cordic_x),
      .o_cordic_y    (frequency_cordic_y),
      .i_cordic_valid(cordic_out_valid),
      .i_cordic_angle(cordic_out_angle),
      .o_omega       (omega),
      .o_omega_pi    (omega_pi),
      .o_seg_shift   (seg_shift)
  );

  angle_t center;
  cdata_t magnitude;
  logic [5:0] t_shift;
  logic [16:0] sinc_gain;
  logic [GAIN_SQ_W-1:0] gain_sq;
  logic [ENERGY_W-1:0] block_energy, slope_energy;
  logic [PAIR_W-1:0] pair_energy;

  sd_est_post_rotation u_rotation (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_valid),
      .i_hold         (block_busy_d),
      .i_seg_re       (i_seg_re),
      .i_seg_im       (i_seg_im),
      .i_mom_re       (i_mom_re),
      .i_mom_im       (i_mom_im),
      .i_slope_re     (i_slope_re),
      .i_slope_im     (i_slope_im),
      .i_slope_mom_re (i_slope_mom_re),
      .i_slope_mom_im (i_slope_mom_im),
      .o_seg_re       (block_seg_re),
      .o_seg_im       (block_seg_im),
      .i_start        (frequency_done),
      .o_busy         (rotation_busy),
      .o_done         (rotation_done),
      .i_len          (p_len_r),
      .i_omega        (omega),
      .i_omega_pi     (omega_pi),
      .i_seg_shift    (seg_shift),
      .o_mul_valid    (mul_valid[PORT_ROTATION]),
      .o_mul_a        (mul_a[PORT_ROTATION]),
      .o_mul_b        (mul_b[PORT_ROTATION]),
      .i_product      (mul_product),
      .o_cordic_valid (rotation_cordic_valid),
      .o_cordic_vector(rotation_cordic_vector),
      .o_cordic_x     (rotation_cordic_x),
      .o_cordic_y     (rotation_cordic_y),
      .o_cordic_angle (rotation_cordic_angle),
      .i_cordic_valid (cordic_out_valid),
      .i_cordic_x     (cordic_out_x),
      .i_cordic_y     (cordic_out_y),
      .i_cordic_angle (cordic_out_angle),
      .o_center       (center),
      .o_magnitude    (magnitude),
      .o_t_shift      (t_shift),
      .o_sinc_gain    (sinc_gain),
      .o_gain_sq      (gain_sq),
      .o_block_energy (block_energy),
      .o_slope_energy (slope_energy),
      .o_pair_energy  (pair_energy)
  );

  logic signed [15:0] omega_q16;
  logic signed [15:0] phase, phase_payload;
  logic [23:0] amplitude;
  logic [47:0] amp_sq;
  wide_t noise;
  logic [47:0] fit_num, fit_den;
  logic fit_ok;

  sd_est_post_amplitude u_amplitude (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (rotation_done),
      .o_busy         (amplitude_busy),
      .o_done         (amplitude_done),
      .i_len          (p_len_r),
      .i_pow          (p_pow_r),
      .i_zs           (p_zs_r),
      .i_ss           (p_ss_r),
      .i_omega        (omega),
      .i_seg_shift    (seg_shift),
      .i_center       (center),
      .i_magnitude    (magnitude),
      .i_t_shift      (t_shift),
      .i_sinc_gain    (sinc_gain),
      .i_gain_sq      (gain_sq),
      .i_block_energy (block_energy),
      .i_slope_energy (slope_energy),
      .i_pair_energy  (pair_energy),
      .o_mul_valid    (mul_valid[PORT_AMPLITUDE]),
      .o_mul_a        (mul_a[PORT_AMPLITUDE]),
      .o_mul_b        (mul_b[PORT_AMPLITUDE]),
      .i_product      (mul_product),
      .o_omega_q16    (omega_q16),
      .o_phase        (phase),
      .o_phase_payload(phase_payload),
      .o_amplitude    (amplitude),
      .o_amp_sq       (amp_sq),
      .o_noise        (noise),
      .o_fit_num      (fit_num),
      .o_fit_den      (fit_den),
      .o_fit_ok       (fit_ok)
  );

  log_t log_amp, log_peak, log_power, log_noise;

  sd_est_post_noise u_noise (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (amplitude_done),
      .o_busy       (noise_busy),
      .o_done       (noise_done),
      .i_amp_sq     (amp_sq),
      .i_fit_num    (fit_num),
      .i_fit_den    (fit_den),
      .i_fit_ok     (fit_ok),
      .i_noise      (noise),
      .i_metric_peak(p_entry.metric_peak),
      .i_power      (p_entry.power),
      .o_log_amp    (log_amp),
      .o_log_peak   (log_peak),
      .o_log_power  (log_power),
      .o_log_noise  (log_noise)
  );

  logic [15:0] llr_mant;
  logic [ 4:0] llr_exp;
  logic [15:0] metric;

  sd_est_post_scale u_scale (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (noise_done),
      .o_busy     (scale_busy),
      .o_done     (scale_done),
      .i_len      (p_len_r),
      .i_llr6     (p_entry.desc.llr6),
      .i_log_amp  (log_amp),
      .i_log_noise(log_noise),
      .i_log_peak (log_peak),
      .i_log_power(log_power),
      .o_mul_valid(mul_valid[PORT_SCALE]),
      .o_mul_a    (mul_a[PORT_SCALE]),
      .o_mul_b    (mul_b[PORT_SCALE]),
      .o_llr_mant (llr_mant),
      .o_llr_exp  (llr_exp),
      .o_metric   (metric)
  );

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  // Es/N0 in dB is the last product of the scale step. The multiplier is idle
  // until the next detection starts, so the product is still there when the
  // result is taken. A noise estimate of 1 LSB^2 under a full-scale amplitude
  // gives about 131 dB, so the product is saturated to the ends of the field.
  localparam int unsigned SNR_WIDE_W = PRODUCT_W - 14;

  logic signed [SNR_WIDE_W-1:0] snr_wide;
  logic snr_over;  // bits above the field are not its sign
  logic signed [15:0] snr_db;

  assign snr_wide = SNR_WIDE_W'(mul_product >>> 14);
  assign snr_over = snr_wide[SNR_WIDE_W-1:15] != {(SNR_WIDE_W - 15) {snr_wide[15]}};
  assign snr_db   = !snr_over ? snr_wide[15:0] : snr_wide[SNR_WIDE_W-1] ? 16'sh8000 : 16'sh7FFF;

  always_ff @(posedge i_clk) begin
    if (p_state_r == P_DONE && !pr_valid_r) begin
      pr_res_r.hdr.desc <= p_entry.desc;
      pr_res_r.hdr.freq <= (omega_q16 + 16'sd8) >>> 4;
      pr_res_r.hdr.phase <= phase;
      pr_res_r.hdr.phase_payload <= phase_payload;
      pr_res_r.hdr.timing <= ar_tau_keep_r;
      pr_res_r.hdr.amplitude <= amplitude[23:20] != 0 ? 16'hFFFF : amplitude[19:4];
      pr_res_r.hdr.snr_db <= snr_db;
      pr_res_r.hdr.metric <= metric;
      pr_res_r.hdr.start_offset <= ar_start_keep_r;
      pr_res_r.hdr.llr_mant <= llr_mant;
      pr_res_r.hdr.llr_exp <= llr_exp;
      pr_res_r.first_sym <= ar_u0_keep_r + sym_num_t'(p_len_r);
      pr_res_r.uw_len <= p_len_r;
      pr_res_r.dropped <= ar_ovf_keep_r;
      pr_res_r.hist <= ar_hist_keep_r;
    end
  end

  assign o_res_valid = pr_valid_r;
  assign o_res = pr_res_r;
  assign o_start = p_start;
  assign o_slot = p_slot_r;

  // Detection fields that only the header copies
  logic unused_entry;
  assign unused_entry = ^p_entry;

  // amplitude bits below the header's LSB
  logic unused_amplitude;
  assign unused_amplitude = ^amplitude[3:0];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start |-> p_state_r == P_IDLE && i_valid)
  else $error("post-processing started while busy");

  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_res_valid && !i_res_ready |=> o_res_valid && $stable(
      o_res
  ))
  else $error("result changed before it was taken");

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {frequency_busy, rotation_busy, amplitude_busy, noise_busy, scale_busy}
  ))
  else $error("two post-processing steps at once");

  a_steps_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frequency_busy || rotation_busy || amplitude_busy || noise_busy || scale_busy
      |-> p_state_r == P_STEPS)
  else $error("post-processing step outside the busy state");

  a_one_cordic_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(frequency_cordic_valid && rotation_cordic_valid))
  else $error("two steps on the shared CORDIC");

  a_cordic_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cordic_out_valid |-> frequency_busy || rotation_busy)
  else $error("CORDIC result outside the frequency and rotation steps");
`endif

endmodule
