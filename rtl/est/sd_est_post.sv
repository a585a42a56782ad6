// Post-processing of the UW sums: frequency, phase, amplitude, noise and scales.
module sd_est_post
  import sd_pkg::*;
  import sd_est_pkg::*;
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

  import sd_est_lut::*;

  localparam int unsigned CORDIC_W = 20;
  localparam int unsigned ANGLE_W = 18;
  localparam int unsigned T_W = CORDIC_W + 3;
  localparam int unsigned SUBS = EST_SUBS;
  localparam int unsigned WIDE_W = 54;
  localparam int unsigned LOG_W = 14;
  localparam int unsigned BLOCK_SQ_W = 44;
  localparam int unsigned ENERGY_W = 44;
  localparam int unsigned GAIN_SQ_W = 18;
  localparam int unsigned PAIR_W = ENERGY_W + 2;  // sum of abs(D'_j + E'_j)^2
  localparam logic signed [LOG_W+2:0] CORR_SHIFT_MAX = (LOG_W + 3)'(WIDE_W - 18);
  localparam int unsigned OMEGA_PI_W = 22;
  localparam int unsigned CROSS_W = ACC_W + OMEGA_PI_W;

  typedef logic signed [CORDIC_W-1:0] cdata_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic logic [5:0] msb_of(input logic [WIDE_W-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (value[i]) position = 6'(i);
    end
    return position;
  endfunction

  function automatic logic [WIDE_W-1:0] magnitude_bits(input wide_t value);
    return value < 0 ? WIDE_W'(-value) : WIDE_W'(value);
  endfunction

  typedef enum logic [4:0] {
    P_IDLE,
    P_XPROD,
    P_XNORM,
    P_XLOAD,
    P_XWAIT,
    P_ROT,
    P_RWAIT,
    P_TNORM,
    P_TLOAD,
    P_TWAIT,
    P_AMP,
    P_LOG,
    P_LWAIT,
    P_CORR1,
    P_CORR2,
    P_CORR3,
    P_CORR4,
    P_NLOG,
    P_NWAIT,
    P_SCALE,
    P_EXP,
    P_DONE
  } p_state_e;

  p_state_e p_state_r;
  logic p_start;
  logic [5:0] p_count_r;
  logic [5:0] xprod_issues;  // four products per block pair
  logic [DET_PTR_W-1:0] p_slot_r;
  det_entry_t p_entry;
  logic [6:0] p_len_r;
  localparam int unsigned BLOCK_ARRAYS = 4;  // block and moment sums, re and im
  localparam int unsigned BLOCK_WORDS = 2 * SUBS;  // D_j and E_j interleaved
  localparam int unsigned ROT_STEPS = 3 * SUBS;  // D_j, E_j and their sum per block
  acc_t [SUBS-1:0] p_seg_re_r;
  acc_t [SUBS-1:0] p_seg_im_r;
  localparam int unsigned BLOCK_IDX_W = $clog2(SUBS);
  logic [BLOCK_IDX_W-1:0] pair_index;  // D_j and D_j+1 at the multiplier
  acc_t p_front_re_r;  // front word of the block arrays
  acc_t p_front_im_r;
  acc_t p_mom_re_r;
  acc_t p_mom_im_r;
  logic [POW_W-1:0] p_pow_r;
  logic signed [POW_W:0] p_zs_r;
  logic [POW_W-1:0] p_ss_r;

  logic [1:0] xp_part_r[3];  // rr, ii, ir or ri
  logic [4:0] xp_weight_r[2];
  wide_t xp_weighted_r;
  wide_t x_re_r, x_im_r;
  logic [2:0] xp_valid_r;
  logic [5:0] shift_r;
  logic [5:0] seg_shift_r;
  logic [5:0] t_shift_r;

  logic cordic_valid_r;
  logic cordic_vector_r;
  cdata_t cordic_x_r, cordic_y_r;
  angle_t cordic_angle_r;
  logic   cordic_out_valid;
  cdata_t cordic_out_x, cordic_out_y;
  angle_t cordic_out_angle;

  angle_t omega_r;  // phase advance over one segment
  logic [4:0] rot_count_r;  // block steps, three per block
  logic [1:0] rot_phase_r;  // D_j, E_j, then their sum
  logic [3:0] rot_out_r;  // rotated blocks back from the CORDIC
  logic signed [ANGLE_W+3:0] turns_r;  // rotation of the next block, 4 times its angle
  logic signed [T_W-1:0] t_re_r, t_im_r;
  angle_t center_r;
  cdata_t mag_r;
  logic [16:0] sinc_gain_r;  // 1.16
  logic [23:0] amp_r;  // 20.4
  logic [23:0] amp_c_r;  // 20.4
  logic [47:0] amp_sq_r;  // 40.8
  wide_t noise_r;  // (L - L/8) N0, 8 fraction bits
  logic [1:0] blk_valid_r;
  logic [1:0] blk_slope_r;  // the item is E_j
  logic blk_pair_valid_r;
  logic [2:0] blk_sq_valid_r;
  logic [1:0] blk_kind_r[3];  // D_j, E_j or D_j + E_j
  logic signed [OMEGA_PI_W-1:0] omega_pi_r;  // pi omega, omega / 2 = omega_pi 2^-22 rad/symbol
  logic signed [CROSS_W-1:0] blk_cross_re_r, blk_cross_im_r;
  acc_t blk_sum_re_r, blk_sum_im_r;
  logic signed [ACC_W:0] blk_derot_re_r, blk_derot_im_r;
  logic signed [ACC_W:0] blk_keep_re_r, blk_keep_im_r;  // D'_j until E'_j arrives
  logic signed [ACC_W:0] blk_pair_re_r, blk_pair_im_r;  // D'_j + E'_j
  logic [ACC_W:0] blk_mag_re_r, blk_mag_im_r;
  logic [BLOCK_SQ_W-1:0] blk_sq_re_r, blk_sq_im_r;
  logic [ENERGY_W-1:0] blk_sq_r;
  logic [ENERGY_W-1:0] blk_energy_r;  // sum of abs(D'_j)^2
  logic [ENERGY_W-1:0] slope_energy_r;  // sum of abs(E'_j)^2
  logic [PAIR_W-1:0] pair_energy_r;  // sum of abs(D'_j + E'_j)^2
  logic [GAIN_SQ_W-1:0] gain_sq_r;  // 1.16
  logic [ENERGY_W+GAIN_SQ_W-23:0] coherent_hi_r;  // upper energy bits times 1/g^2
  wide_t coherent_r;  // energy over g^2, 4 fraction bits
  logic [3:0] amp_step_r;

  // Shared multiplier of the segment cross products and of the products
  // used once per detection
  localparam int unsigned MUL_W = ACC_W + 1;
  logic signed [MUL_W-1:0] mul_a_r, mul_b_r;
  logic signed [2*MUL_W-1:0] mul_p_r;
  logic [LOG_W-1:0] log_amp_r, log_noise_r, log_peak_r, log_power_r;
  logic signed [LOG_W+2:0] llr_log_r, metric_log_r;
  logic [15:0] llr_mant_r;
  logic [4:0] llr_exp_r;
  logic [15:0] metric_r;
  logic [17:0] amp_scale_r;
  logic [LOG_W-1:0] log_length_r;
  logic signed [15:0] omega_q16_r, center_q16_r;
  logic signed [15:0] back_round_r, ahead_round_r;
  logic signed [15:0] phase_r, phase_payload_r;
  logic [47:0] noise_in_r;  // noise as the logarithm reads it
  logic [LOG_W-1:0] dof_log_r;  // log2(L / (L - L/8 - 1/2)), 6.8

  // Slope fit of the noise
  logic signed [PAIR_W:0] pair_less_r;  // abs(D' + E')^2 less abs(D')^2
  logic signed [PAIR_W:0] dot_twice_r;  // 2 sum of Re(D'_j conj(E'_j))
  logic signed [POW_W+1:0] fit_num_r;  // Re(z conj(s)) left after the blocks
  logic signed [POW_W+1:0] fit_den_r;  // abs(s)^2 left after the blocks
  logic [47:0] fit_num_mag_r;
  logic [47:0] fit_den_pos_r;
  logic fit_ok_r;
  logic [LOG_W-1:0] log_num_r, log_den_r;
  logic signed [LOG_W+2:0] corr_log_r;
  logic corr_ok_r;
  wide_t corr_r;  // num^2 / den, 8 fraction bits
  wide_t noise_fit_r;
  logic [2:0] log_issue_r;
  logic [2:0] log_count_r;
  logic log_in_valid;
  logic [47:0] log_in;
  logic log_out_valid;
  logic [LOG_W-1:0] log_out;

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
  // four products for each of the L / 8 - 1 block pairs
  assign xprod_issues = p_len_r[6:1] - 6'd4;
  assign pair_index = p_count_r[BLOCK_IDX_W+1:2];
  assign p_entry = i_entry;

  function automatic logic [17:0] amp_scale(input logic [6:0] length);
    case (length)
      7'd32:   return 18'd136708;
      7'd48:   return 18'd91139;
      default: return 18'd68354;
    endcase
  endfunction

  function automatic logic [LOG_W-1:0] dof_log(input logic [6:0] length);
    case (length)
      7'd32:   return LOG_W'(56);
      7'd48:   return LOG_W'(54);
      default: return LOG_W'(53);
    endcase
  endfunction

  function automatic logic [LOG_W-1:0] log_length(input logic [6:0] length);
    case (length)
      7'd32:   return LOG_W'(1280);
      7'd48:   return LOG_W'(1430);
      default: return LOG_W'(1536);
    endcase
  endfunction

  // Weight (j + 1) (N - 1 - j) of pair j of N = L / 8 blocks
  function automatic logic [4:0] pair_weight(input logic [3:0] blocks, input logic [2:0] pair);
    case ({blocks, pair})
      {4'd4, 3'd1}: return 5'd4;
      {4'd4, 3'd0}, {4'd4, 3'd2}: return 5'd3;
      {4'd6, 3'd0}, {4'd6, 3'd4}: return 5'd5;
      {4'd6, 3'd1}, {4'd6, 3'd3}: return 5'd8;
      {4'd6, 3'd2}: return 5'd9;
      {4'd8, 3'd0}, {4'd8, 3'd6}: return 5'd7;
      {4'd8, 3'd1}, {4'd8, 3'd5}: return 5'd12;
      {4'd8, 3'd2}, {4'd8, 3'd4}: return 5'd15;
      default: return 5'd16;
    endcase
  endfunction

  // w p, each weight a sum or difference of two powers of two
  function automatic wide_t pair_weighted(input wide_t product, input logic [4:0] weight);
    case (weight)
      5'd3:    return (product <<< 1) + product;
      5'd4:    return product <<< 2;
      5'd5:    return (product <<< 2) + product;
      5'd7:    return (product <<< 3) - product;
      5'd8:    return product <<< 3;
      5'd9:    return (product <<< 3) + product;
      5'd12:   return (product <<< 3) + (product <<< 2);
      5'd15:   return (product <<< 4) - product;
      default: return product <<< 4;
    endcase
  endfunction

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r <= P_IDLE;
      pr_valid_r <= 1'b0;
      xp_valid_r <= '0;
      blk_valid_r <= '0;
      cordic_valid_r <= 1'b0;
      log_issue_r <= '0;
    end else begin
      xp_valid_r <= {xp_valid_r[1:0], p_state_r == P_XPROD && p_count_r < xprod_issues};
      blk_valid_r <= {blk_valid_r[0], p_state_r == P_ROT && rot_count_r < 5'(ROT_STEPS) && rot_phase_r != 2'd2};
      blk_slope_r <= {blk_slope_r[0], rot_phase_r == 2'd1};
      blk_pair_valid_r <= blk_valid_r[1] && blk_slope_r[1];
      blk_sq_valid_r <= {blk_sq_valid_r[1:0], blk_valid_r[1] || blk_pair_valid_r};
      cordic_valid_r <= p_state_r == P_XLOAD || p_state_r == P_TLOAD ||
          (p_state_r == P_ROT && rot_count_r < 5'(ROT_STEPS) && rot_phase_r == 2'd0);
      log_issue_r <= p_state_r == P_LOG ? log_issue_r + 1'b1 : '0;
      case (p_state_r)
        P_IDLE:  if (p_start) p_state_r <= P_XPROD;
        P_XPROD: if (p_count_r == xprod_issues + 6'd2) p_state_r <= P_XNORM;
        P_XNORM: p_state_r <= P_XLOAD;
        P_XLOAD: p_state_r <= P_XWAIT;
        P_XWAIT: if (cordic_out_valid) p_state_r <= P_ROT;
        P_ROT:   if (rot_count_r == 5'(ROT_STEPS - 1)) p_state_r <= P_RWAIT;
        P_RWAIT: if (cordic_out_valid && rot_out_r == 4'(SUBS - 1)) p_state_r <= P_TNORM;
        P_TNORM: p_state_r <= P_TLOAD;
        P_TLOAD: p_state_r <= P_TWAIT;
        P_TWAIT: if (cordic_out_valid) p_state_r <= P_AMP;
        P_AMP:   if (amp_step_r == 4'd8) p_state_r <= P_LOG;
        P_LOG:   if (log_issue_r == 3'd4) p_state_r <= P_LWAIT;
        P_LWAIT: if (log_out_valid && log_count_r == 3'd4) p_state_r <= P_CORR1;
        P_CORR1: p_state_r <= P_CORR2;
        P_CORR2: p_state_r <= P_CORR3;
        P_CORR3: p_state_r <= P_CORR4;
        P_CORR4: p_state_r <= P_NLOG;
        P_NLOG:  p_state_r <= P_NWAIT;
        P_NWAIT: if (log_out_valid) p_state_r <= P_SCALE;
        P_SCALE: p_state_r <= P_EXP;
        P_EXP:   p_state_r <= P_DONE;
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

  // BLOCK ARRAYS
  // The load and step enables of the block arrays reach 3,072 flops, so
  // each word of each array has its own registered copy. busy copies
  // p_state_r != P_IDLE, step copies a P_ROT step that takes a word.
  logic block_busy_d, block_step_d;

  assign block_busy_d = p_start || (p_state_r != P_IDLE && !(p_state_r == P_DONE && !pr_valid_r));
  assign block_step_d = (p_state_r == P_XWAIT && cordic_out_valid) ||
      (p_state_r == P_ROT && rot_count_r < 5'(ROT_STEPS - 2) && rot_phase_r != 2'd1);

  acc_t [BLOCK_WORDS-1:0] block_in[BLOCK_ARRAYS];
  acc_t [BLOCK_WORDS-1:0] block_r[BLOCK_ARRAYS];
  logic [BLOCK_WORDS-1:0] block_busy_q[BLOCK_ARRAYS];
  logic [BLOCK_WORDS-1:0] block_step_q[BLOCK_ARRAYS];

  for (genvar j = 0; j < SUBS; j++) begin : g_interleave
    assign block_in[0][2*j] = i_seg_re[j];
    assign block_in[1][2*j] = i_seg_im[j];
    assign block_in[2][2*j] = i_mom_re[j];
    assign block_in[3][2*j] = i_mom_im[j];
    assign block_in[0][2*j+1] = i_slope_re[j];
    assign block_in[1][2*j+1] = i_slope_im[j];
    assign block_in[2][2*j+1] = i_slope_mom_re[j];
    assign block_in[3][2*j+1] = i_slope_mom_im[j];
    assign p_seg_re_r[j] = block_r[0][2*j];
    assign p_seg_im_r[j] = block_r[1][2*j];
  end

  for (genvar array = 0; array < BLOCK_ARRAYS; array++) begin : g_block_array
    for (genvar word = 0; word < BLOCK_WORDS; word++) begin : g_word
      sd_reg_copy #(
          .WIDTH(2)
      ) u_enable (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_d({block_busy_d, block_step_d}),
          .o_q({block_busy_q[array][word], block_step_q[array][word]})
      );

      acc_t next_word;

      if (word < BLOCK_WORDS - 1) begin : g_shift
        assign next_word = block_r[array][word+1];
      end else begin : g_last
        assign next_word = '0;
      end

      always_ff @(posedge i_clk) begin
        if (!block_busy_q[array][word] && i_valid) begin
          block_r[array][word] <= block_in[array][word];
        end else if (block_step_q[array][word]) begin
          block_r[array][word] <= next_word;
        end
      end
    end
  end

  assign p_front_re_r = block_r[0][0];
  assign p_front_im_r = block_r[1][0];
  assign p_mom_re_r = block_r[2][0];
  assign p_mom_im_r = block_r[3][0];

  // DATAPATH
  always_ff @(posedge i_clk) begin
    case (p_state_r)
      P_IDLE: begin
        if (p_start) begin
          p_slot_r <= i_slot;
          p_len_r <= i_len;
          amp_scale_r <= amp_scale(i_len);
          log_length_r <= log_length(i_len);
          dof_log_r <= dof_log(i_len);
          p_pow_r <= i_pow;
          p_zs_r <= i_zs;
          p_ss_r <= i_ss;
          p_count_r <= '0;
          x_re_r <= '0;
          x_im_r <= '0;
        end
      end
      P_XPROD: begin
        p_count_r <= p_count_r + 1'b1;
      end
      P_XNORM: begin
        logic [WIDE_W-1:0] seg_bits;
        shift_r <= msb_of(magnitude_bits(x_re_r) | magnitude_bits(x_im_r));
        seg_bits = '0;
        for (int j = 0; j < SUBS; j++) begin
          seg_bits = seg_bits | magnitude_bits(WIDE_W'(p_seg_re_r[j])) |
              magnitude_bits(WIDE_W'(p_seg_im_r[j]));
        end
        seg_shift_r <= msb_of(seg_bits) > 6'd15 ? msb_of(seg_bits) - 6'd15 : 6'd0;
      end
      P_XLOAD: begin
        logic [5:0] down;
        down = shift_r > 6'd16 ? shift_r - 6'd16 : 6'd0;
        cordic_vector_r <= 1'b1;
        cordic_x_r <= CORDIC_W'(x_re_r >>> down);
        cordic_y_r <= CORDIC_W'(x_im_r >>> down);
        cordic_angle_r <= '0;
        rot_count_r <= '0;
        rot_phase_r <= '0;
        rot_out_r <= '0;
      end
      P_XWAIT: begin
        if (cordic_out_valid) begin
          // The cross products span 8 symbols, omega the 16 of a segment.
          omega_r <= cordic_out_angle <<< 1;
          omega_pi_r <= OMEGA_PI_W'((36'(cordic_out_angle) * 36'sd51472) >>> 13);
          turns_r <= (ANGLE_W + 4)'(cordic_out_angle <<< 1) *
              (ANGLE_W + 4)'(signed'({1'b0, p_len_r[6:3]}) - 5'sd1);
        end
        t_re_r <= '0;
        t_im_r <= '0;
      end
      P_ROT: begin
        // Block j is centred 4 (nsub - 1 - 2j) symbols before the UW centre.
        // The words shift down by one per step and the angle moves by
        // -omega / 2 per block, so no index mux sits before the CORDIC or a
        // multiply. Each block takes three steps (D_j, E_j, then a free
        // slot in which the squarer takes D'_j + E'_j).
        if (rot_count_r < 5'(ROT_STEPS)) begin
          if (rot_phase_r == 2'd0) begin
            cordic_vector_r <= 1'b0;
            cordic_x_r <= CORDIC_W'(p_front_re_r >>> seg_shift_r);
            cordic_y_r <= CORDIC_W'(p_front_im_r >>> seg_shift_r);
            cordic_angle_r <= ANGLE_W'(turns_r >>> 2);
            turns_r <= turns_r - ((ANGLE_W + 4)'(omega_r) <<< 1);
          end
          rot_count_r <= rot_count_r + 1'b1;
          rot_phase_r <= rot_phase_r == 2'd2 ? 2'd0 : rot_phase_r + 1'b1;
        end
        // Sinc loss of the blocks on the shared multiplier, whose product
        // arrives two steps after its operands.
        case (rot_count_r)
          5'd0: begin
            logic signed [15:0] omega_q16;
            omega_q16 = 16'(omega_r >>> 2);
            mul_a_r <= MUL_W'(unsigned'(omega_q16 < 0 ? -omega_q16 : omega_q16));
            mul_b_r <= MUL_W'(unsigned'(omega_q16 < 0 ? -omega_q16 : omega_q16));
          end
          // 1 + (8 pi f)^2 (1 - 1/64) / 6 with f = omega / 2^20
          5'd2: begin
            mul_a_r <= MUL_W'(mul_p_r[31:8]);
            mul_b_r <= MUL_W'(1658);
          end
          5'd4: sinc_gain_r <= 17'(65536 + (mul_p_r >> 20));
          // 1 / g^2 = 1 - 2x + 4.75 x^2 for the derotated blocks, x = sinc_gain - 1
          5'd5: begin
            mul_a_r <= MUL_W'(sinc_gain_r[15:0]);
            mul_b_r <= MUL_W'(sinc_gain_r[15:0]);
          end
          5'd7: begin
            mul_a_r <= MUL_W'(mul_p_r[31:8]);
            mul_b_r <= MUL_W'(152);
          end
          5'd9: begin
            gain_sq_r <= GAIN_SQ_W'(18'(65536) - (18'(sinc_gain_r[15:0]) << 1) + 18'(mul_p_r >> 13));
          end
          default: ;
        endcase
      end
      P_TNORM: begin
        logic [5:0] top;
        top = msb_of(magnitude_bits(WIDE_W'(t_re_r)) | magnitude_bits(WIDE_W'(t_im_r)));
        t_shift_r <= top > 6'd16 ? top - 6'd16 : 6'd0;
      end
      P_TLOAD: begin
        cordic_vector_r <= 1'b1;
        cordic_x_r <= CORDIC_W'(t_re_r >>> t_shift_r);
        cordic_y_r <= CORDIC_W'(t_im_r >>> t_shift_r);
        cordic_angle_r <= '0;
      end
      P_TWAIT: begin
        if (cordic_out_valid) begin
          center_r <= cordic_out_angle;
          mag_r <= cordic_out_x;
        end
        amp_step_r <= '0;
      end
      // Amplitude and noise, one product per step on the shared multiplier.
      // The energy is multiplied by 1/g^2 in two halves of 22 bits.
      P_AMP: begin
        amp_step_r <= amp_step_r + 1'b1;
        case (amp_step_r)
          4'd0: begin
            mul_a_r <= MUL_W'(unsigned'(mag_r));
            mul_b_r <= MUL_W'(amp_scale_r);
            omega_q16_r <= 16'((omega_r + angle_t'(2)) >>> 2);
            center_q16_r <= 16'((center_r + angle_t'(2)) >>> 2);
            pair_less_r <= signed'((PAIR_W + 1)'(pair_energy_r)) - signed'((PAIR_W + 1)'(blk_energy_r));
          end
          4'd1: begin
            mul_a_r <= MUL_W'(blk_energy_r[ENERGY_W-1:22]);
            mul_b_r <= MUL_W'(gain_sq_r);
            dot_twice_r <= pair_less_r - signed'((PAIR_W + 1)'(slope_energy_r));
            fit_den_r <= signed'((POW_W + 2)'(p_ss_r)) - signed'((POW_W + 2)'(slope_energy_r >> 4));
          end
          4'd2: begin
            logic [5:0] total;
            total = seg_shift_r + t_shift_r;
            amp_r <= total >= 6'd20 ? 24'(mul_p_r[39:0] << (total - 6'd20)) :
                24'(mul_p_r[39:0] >> (6'd20 - total));
            mul_a_r <= MUL_W'(blk_energy_r[21:0]);
            mul_b_r <= MUL_W'(gain_sq_r);
            fit_num_r <= (POW_W + 2)'(p_zs_r) - (POW_W + 2)'(dot_twice_r >>> 5);
          end
          4'd3: begin
            coherent_hi_r <= (ENERGY_W + GAIN_SQ_W - 22)'(mul_p_r);
            mul_a_r <= MUL_W'(amp_r);
            mul_b_r <= MUL_W'(sinc_gain_r);
            fit_num_mag_r <= 48'(unsigned'(fit_num_r < 0 ? -fit_num_r : fit_num_r));
            fit_den_pos_r <= 48'(fit_den_r);
            fit_ok_r <= fit_den_r > 0 && fit_num_r != 0;
          end
          // phase turned back to the first UW symbol and on to the payload
          4'd4: begin
            coherent_r <= (WIDE_W'(coherent_hi_r) << 10) + WIDE_W'(mul_p_r[39:12]);
            mul_a_r <= MUL_W'(omega_q16_r);
            mul_b_r <= MUL_W'(p_len_r - 1'b1);
          end
          4'd5: begin
            amp_c_r <= 24'(mul_p_r >> 16);
            // The noise is taken from the block energies rather than from L a^2,
            // because an amplitude error enters L a^2 multiplied by the SNR.
            noise_r <= (WIDE_W'(p_pow_r) << 8) - coherent_r;
            mul_a_r <= MUL_W'(omega_q16_r);
            mul_b_r <= MUL_W'(p_len_r + 1'b1);
          end
          4'd6: begin
            back_round_r <= 16'((mul_p_r + (2 * MUL_W)'(16)) >>> 5);
            mul_a_r <= MUL_W'(amp_c_r);
            mul_b_r <= MUL_W'(amp_c_r);
          end
          4'd7: begin
            ahead_round_r <= 16'((mul_p_r + (2 * MUL_W)'(16)) >>> 5);
            phase_r <= center_q16_r - back_round_r;
          end
          4'd8: begin
            amp_sq_r <= 48'(mul_p_r);
            phase_payload_r <= center_q16_r + ahead_round_r;
          end
          default: ;
        endcase
      end
      // num^2 / den in the log domain, then taken from the noise
      P_CORR1: begin
        corr_log_r <= signed'((LOG_W + 3)'(log_num_r) <<< 1) - signed'((LOG_W + 3)'(log_den_r));
        corr_ok_r  <= fit_ok_r;
      end
      P_CORR2: begin
        logic signed [LOG_W+2:0] whole;
        logic [15:0] frac;
        // 8 fraction bits in the result, 15 in the table value
        whole = (corr_log_r >>> 8) - (LOG_W + 3)'(7);
        frac  = exp2_frac(corr_log_r[7:2]);
        if (!corr_ok_r || whole < -16) begin
          corr_r <= '0;
        end else if (whole > CORR_SHIFT_MAX) begin
          corr_r <= {2'b01, {(WIDE_W - 2) {1'b0}}};
        end else if (whole < 0) begin
          corr_r <= WIDE_W'(frac >> (-whole));
        end else begin
          corr_r <= WIDE_W'(frac) << whole;
        end
      end
      P_CORR3: noise_fit_r <= noise_r - corr_r;
      P_CORR4: noise_in_r <= noise_fit_r <= 0 ? 48'd1 : 48'(noise_fit_r);
      P_SCALE: begin
        logic signed [LOG_W+2:0] ratio;
        ratio = signed'((LOG_W + 3)'(log_amp_r)) + signed'((LOG_W + 3)'(log_length_r)) -
            signed'((LOG_W + 3)'(log_noise_r)) - signed'((LOG_W + 3)'(dof_log_r));
        // dB = 10 log10(2) log2, 49321 in 1.14, on the shared multiplier
        mul_a_r <= MUL_W'(ratio);
        mul_b_r <= MUL_W'(49321);
        llr_log_r <= signed'((LOG_W + 3)'(log_amp_r >> 1)) + signed'((LOG_W + 3)'(log_length_r)) +
            (LOG_W + 3)'(5 * 256) - signed'((LOG_W + 3)'(dof_log_r)) -
            signed'((LOG_W + 3)'(log_noise_r)) + (p_entry.desc.cfg.llr6 ? (LOG_W + 3)'(512) : '0);
        metric_log_r <= signed'((LOG_W + 3)'(log_peak_r)) - signed'((LOG_W + 3)'(log_power_r)) +
            (LOG_W + 3)'(7 * 256);
      end
      P_EXP: begin
        logic signed [LOG_W+2:0] whole;
        logic [15:0] frac;
        logic [31:0] shifted;
        // LLR scale
        whole = llr_log_r >>> 8;
        frac  = exp2_frac(llr_log_r[7:2]);
        if (whole > 15) begin
          llr_mant_r <= 16'hFFFF;
          llr_exp_r  <= '0;
        end else if (whole < -16) begin
          llr_mant_r <= '0;
          llr_exp_r  <= 5'd31;
        end else begin
          llr_mant_r <= frac;
          llr_exp_r  <= 5'(15 - whole);
        end
        // C / 2P
        whole = metric_log_r >>> 8;
        frac = exp2_frac(metric_log_r[7:2]);
        shifted = 32'(frac) << whole[4:0];
        if (whole > 15) metric_r <= 16'hFFFF;
        else if (whole < 0) metric_r <= '0;
        else metric_r <= 16'(shifted >> 15);
      end
      default: ;
    endcase

    // logarithms return in issue order
    if (p_state_r == P_AMP) begin
      log_count_r <= '0;
    end else if (log_out_valid) begin
      log_count_r <= log_count_r + 1'b1;
      case (log_count_r)
        3'd0: log_amp_r <= log_out;
        3'd1: log_num_r <= log_out;
        3'd2: log_den_r <= log_out;
        3'd3: log_peak_r <= log_out;
        3'd4: log_power_r <= log_out;
        default: log_noise_r <= log_out;
      endcase
    end

    // rotated blocks, issued on P_ROT steps and summed in P_ROT and P_RWAIT
    if ((p_state_r == P_ROT || p_state_r == P_RWAIT) && cordic_out_valid) begin
      t_re_r <= t_re_r + T_W'(cordic_out_x);
      t_im_r <= t_im_r + T_W'(cordic_out_y);
      rot_out_r <= rot_out_r + 1'b1;
    end

    // BLOCK CROSS PRODUCTS
    // sum of w_j D(j+1) conj(D(j)), one real product per clock on the shared
    // multiplier, with w_j = (j + 1) (N - 1 - j) for N blocks. With these
    // weights the angle is close to the least-squares slope of the block
    // phases, within 5 % of the bound in RMS, where cross products of
    // 16-symbol sums lose up to 17 % at L = 32. The operands are selected
    // from the block arrays, which hold still until the CORDIC returns.
    if (p_state_r == P_XPROD && p_count_r < xprod_issues) begin
      case (p_count_r[1:0])
        2'd0: begin
          mul_a_r <= MUL_W'(p_seg_re_r[pair_index+1'b1]);
          mul_b_r <= MUL_W'(p_seg_re_r[pair_index]);
        end
        2'd1: begin
          mul_a_r <= MUL_W'(p_seg_im_r[pair_index+1'b1]);
          mul_b_r <= MUL_W'(p_seg_im_r[pair_index]);
        end
        2'd2: begin
          mul_a_r <= MUL_W'(p_seg_im_r[pair_index+1'b1]);
          mul_b_r <= MUL_W'(p_seg_re_r[pair_index]);
        end
        default: begin
          mul_a_r <= MUL_W'(p_seg_re_r[pair_index+1'b1]);
          mul_b_r <= MUL_W'(p_seg_im_r[pair_index]);
        end
      endcase
    end
    xp_part_r[0] <= p_count_r[1:0];
    xp_part_r[1] <= xp_part_r[0];
    xp_part_r[2] <= xp_part_r[1];
    xp_weight_r[0] <= pair_weight(p_len_r[6:3], p_count_r[4:2]);
    xp_weight_r[1] <= xp_weight_r[0];
    if (xp_valid_r[1]) begin
      xp_weighted_r <= pair_weighted(WIDE_W'(mul_p_r), xp_weight_r[1]);
    end
    if (xp_valid_r[2]) begin
      case (xp_part_r[2])
        2'd0, 2'd1: x_re_r <= x_re_r + xp_weighted_r;
        2'd2: x_im_r <= x_im_r + xp_weighted_r;
        default: x_im_r <= x_im_r - xp_weighted_r;
      endcase
    end

    // COHERENT ENERGY OF THE BLOCKS
    // Each block is derotated to first order with its moment sum M_j, as
    // D'_j = D_j - j (omega / 2) M_j. Without it the signal-noise cross term
    // inside a block grows with f sqrt(Es/N0) and swamps the noise at 20 dB.
    // The slope sums E_j follow their blocks through the same derotation
    // and squarer, and sum Re(D'_j conj(E'_j)) is taken from the squares of
    // D'_j, E'_j and D'_j + E'_j, so the fit needs no multiplier of its own.
    if (p_state_r == P_ROT && rot_count_r < 5'(ROT_STEPS) && rot_phase_r != 2'd2) begin
      logic signed [CROSS_W-1:0] factor;
      factor = CROSS_W'(omega_pi_r);
      blk_cross_re_r <= CROSS_W'(p_mom_im_r) * factor;
      blk_cross_im_r <= CROSS_W'(p_mom_re_r) * factor;
      blk_sum_re_r   <= p_front_re_r;
      blk_sum_im_r   <= p_front_im_r;
    end
    if (blk_valid_r[0]) begin
      blk_derot_re_r <= (ACC_W + 1)'(blk_sum_re_r) + (ACC_W + 1)'(blk_cross_re_r >>> 22);
      blk_derot_im_r <= (ACC_W + 1)'(blk_sum_im_r) - (ACC_W + 1)'(blk_cross_im_r >>> 22);
    end
    if (blk_valid_r[1]) begin
      if (blk_slope_r[1]) begin
        blk_pair_re_r <= blk_keep_re_r + blk_derot_re_r;
        blk_pair_im_r <= blk_keep_im_r + blk_derot_im_r;
      end else begin
        blk_keep_re_r <= blk_derot_re_r;
        blk_keep_im_r <= blk_derot_im_r;
      end
    end

    // SQUARES
    if (blk_valid_r[1]) begin
      blk_mag_re_r <= blk_derot_re_r < 0 ? (ACC_W + 1)'(-blk_derot_re_r) : (ACC_W + 1)'(blk_derot_re_r);
      blk_mag_im_r <= blk_derot_im_r < 0 ? (ACC_W + 1)'(-blk_derot_im_r) : (ACC_W + 1)'(blk_derot_im_r);
      blk_kind_r[0] <= blk_slope_r[1] ? 2'd1 : 2'd0;
    end else if (blk_pair_valid_r) begin
      blk_mag_re_r <= blk_pair_re_r < 0 ? (ACC_W + 1)'(-blk_pair_re_r) : (ACC_W + 1)'(blk_pair_re_r);
      blk_mag_im_r <= blk_pair_im_r < 0 ? (ACC_W + 1)'(-blk_pair_im_r) : (ACC_W + 1)'(blk_pair_im_r);
      blk_kind_r[0] <= 2'd2;
    end
    if (blk_sq_valid_r[0]) begin
      blk_sq_re_r <= BLOCK_SQ_W'(blk_mag_re_r) * BLOCK_SQ_W'(blk_mag_re_r);
      blk_sq_im_r <= BLOCK_SQ_W'(blk_mag_im_r) * BLOCK_SQ_W'(blk_mag_im_r);
      blk_kind_r[1] <= blk_kind_r[0];
    end
    if (blk_sq_valid_r[1]) begin
      blk_sq_r <= ENERGY_W'(blk_sq_re_r) + ENERGY_W'(blk_sq_im_r);
      blk_kind_r[2] <= blk_kind_r[1];
    end
    if (p_start) begin
      blk_energy_r <= '0;
      slope_energy_r <= '0;
      pair_energy_r <= '0;
    end else if (blk_sq_valid_r[2]) begin
      case (blk_kind_r[2])
        2'd0: blk_energy_r <= blk_energy_r + blk_sq_r;
        2'd1: slope_energy_r <= slope_energy_r + blk_sq_r;
        default: pair_energy_r <= pair_energy_r + PAIR_W'(blk_sq_r);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    mul_p_r <= mul_a_r * mul_b_r;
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

  // LOGARITHMS
  always_comb begin
    log_in_valid = p_state_r == P_LOG || p_state_r == P_NLOG;
    if (p_state_r == P_NLOG) begin
      log_in = noise_in_r;
    end else begin
      case (log_issue_r)
        3'd0: log_in = amp_sq_r;
        3'd1: log_in = fit_num_mag_r;
        3'd2: log_in = fit_den_pos_r;
        3'd3: log_in = 48'(p_entry.metric_peak);
        default: log_in = 48'(p_entry.power);
      endcase
    end
  end

  sd_est_log2 #(
      .IN_W(48)
  ) u_log2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(log_in_valid),
      .i_value(log_in),
      .o_valid(log_out_valid),
      .o_log  (log_out)
  );

  // RESULT
  always_ff @(posedge i_clk) begin
    if (p_state_r == P_DONE && !pr_valid_r) begin
      pr_res_r.hdr.desc <= p_entry.desc;
      pr_res_r.hdr.freq <= (omega_q16_r + 16'sd8) >>> 4;
      pr_res_r.hdr.phase <= phase_r;
      pr_res_r.hdr.phase_payload <= phase_payload_r;
      pr_res_r.hdr.timing <= ar_tau_keep_r;
      pr_res_r.hdr.amplitude <= amp_c_r[23:20] != 0 ? 16'hFFFF : amp_c_r[19:4];
      pr_res_r.hdr.snr_db <= 16'(mul_p_r >>> 14);
      pr_res_r.hdr.metric <= metric_r;
      pr_res_r.hdr.start_offset <= ar_start_keep_r;
      pr_res_r.hdr.llr_mant <= llr_mant_r;
      pr_res_r.hdr.llr_exp <= llr_exp_r;
      pr_res_r.first_sym <= ar_u0_keep_r + sym_num_t'(p_len_r);
      pr_res_r.uw_len <= p_len_r;
      pr_res_r.dropped <= ar_ovf_keep_r;
      pr_res_r.hist <= ar_hist_keep_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_start) begin
      ar_tau_keep_r <= i_tau;
      ar_start_keep_r <= i_start_offset;
      ar_u0_keep_r <= i_u0;
      ar_ovf_keep_r <= i_overwritten;
      ar_hist_keep_r <= i_hist;
    end
  end

  assign o_res_valid = pr_valid_r;
  assign o_res = pr_res_r;
  assign o_start = p_start;
  assign o_slot = p_slot_r;

  // Detection fields that only the header copies
  logic unused_entry;
  assign unused_entry = ^p_entry;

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

  a_block_enables :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_busy_q[0][0] == (p_state_r != P_IDLE) &&
      block_step_q[0][0] == (p_state_r == P_ROT && rot_count_r < 5'(ROT_STEPS - 1) && rot_phase_r != 2'd2))
  else $error("block array enable copy differs from the state");

  a_cordic_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cordic_out_valid |-> p_state_r inside {P_XWAIT, P_ROT, P_RWAIT, P_TWAIT})
  else $error("CORDIC result outside a wait state");
`endif

endmodule
