// Block rotation to the UW centre, centre phase, magnitude and block energies.
module sd_est_post_rotation
  import sd_est_pkg::*;
  import sd_est_post_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,          // UW sums ready
    input  logic                      i_hold,           // post-processing busy in the next clock
    input  acc_t      [ EST_SUBS-1:0] i_seg_re,
    input  acc_t      [ EST_SUBS-1:0] i_seg_im,
    input  acc_t      [ EST_SUBS-1:0] i_mom_re,
    input  acc_t      [ EST_SUBS-1:0] i_mom_im,
    input  acc_t      [ EST_SUBS-1:0] i_slope_re,
    input  acc_t      [ EST_SUBS-1:0] i_slope_im,
    input  acc_t      [ EST_SUBS-1:0] i_slope_mom_re,
    input  acc_t      [ EST_SUBS-1:0] i_slope_mom_im,
    output acc_t      [ EST_SUBS-1:0] o_seg_re,         // D_j as taken in
    output acc_t      [ EST_SUBS-1:0] o_seg_im,
    input  logic                      i_start,
    output logic                      o_busy,
    output logic                      o_done,
    input  logic      [          6:0] i_len,
    input  angle_t                    i_omega,
    input  omega_pi_t                 i_omega_pi,
    input  logic      [          5:0] i_seg_shift,
    output logic                      o_mul_valid,
    output operand_t                  o_mul_a,
    output operand_t                  o_mul_b,
    input  product_t                  i_product,
    output logic                      o_cordic_valid,
    output logic                      o_cordic_vector,
    output cdata_t                    o_cordic_x,
    output cdata_t                    o_cordic_y,
    output angle_t                    o_cordic_angle,
    input  logic                      i_cordic_valid,
    input  cdata_t                    i_cordic_x,
    input  cdata_t                    i_cordic_y,
    input  angle_t                    i_cordic_angle,
    output angle_t                    o_center,         // phase at the UW centre
    output cdata_t                    o_magnitude,
    output logic      [          5:0] o_t_shift,
    output logic      [         16:0] o_sinc_gain,      // 1.16
    output logic      [GAIN_SQ_W-1:0] o_gain_sq,        // 1/g^2, 1.16
    output logic      [ ENERGY_W-1:0] o_block_energy,   // sum of abs(D'_j)^2
    output logic      [ ENERGY_W-1:0] o_slope_energy,   // sum of abs(E'_j)^2
    output logic      [   PAIR_W-1:0] o_pair_energy     // sum of abs(D'_j + E'_j)^2
);

  localparam int unsigned SUBS = EST_SUBS;
  localparam int unsigned T_W = CORDIC_W + 3;
  localparam int unsigned BLOCK_SQ_W = 44;
  localparam int unsigned CROSS_W = ACC_W + OMEGA_PI_W;
  localparam int unsigned BLOCK_ARRAYS = 4;  // block and moment sums, re and im
  localparam int unsigned BLOCK_WORDS = 2 * SUBS;  // D_j and E_j interleaved
  localparam int unsigned ROT_STEPS = 3 * SUBS;  // D_j, E_j and their sum per block

  typedef enum logic [2:0] {
    P_IDLE,
    P_ROT,
    P_RWAIT,
    P_TNORM,
    P_TLOAD,
    P_TWAIT
  } p_state_e;

  p_state_e p_state_r;
  logic rot_issue;  // a block step
  logic [4:0] rot_count_r;  // block steps, three per block
  logic [1:0] rot_phase_r;  // D_j, E_j, then their sum
  logic [3:0] rot_out_r;  // rotated blocks back from the CORDIC
  logic signed [ANGLE_W+1:0] turns_r;  // rotation of the next block, 4 times its angle
  logic signed [T_W-1:0] t_re_r, t_im_r;
  logic [5:0] t_shift_r;
  angle_t center_r;
  cdata_t mag_r;
  logic [16:0] sinc_gain_r;
  logic [GAIN_SQ_W-1:0] gain_sq_r;
  acc_t front_re, front_im;  // front word of the block arrays
  acc_t front_mom_re, front_mom_im;

  logic [1:0] blk_valid_r;
  logic [1:0] blk_slope_r;  // the item is E_j
  logic blk_pair_valid_r;
  logic [2:0] blk_sq_valid_r;
  logic [1:0] blk_kind_r[3];  // D_j, E_j or D_j + E_j
  acc_t blk_cross_re_r, blk_cross_im_r;
  acc_t blk_sum_re_r, blk_sum_im_r;
  logic signed [ACC_W:0] blk_derot_re_r, blk_derot_im_r;
  logic signed [ACC_W:0] blk_keep_re_r, blk_keep_im_r;  // D'_j until E'_j arrives
  logic signed [ACC_W:0] blk_pair_re_r, blk_pair_im_r;  // D'_j + E'_j
  logic [ACC_W:0] blk_mag_re_r, blk_mag_im_r;
  logic [BLOCK_SQ_W-1:0] blk_sq_re_r, blk_sq_im_r;
  logic [ENERGY_W-1:0] blk_sq_r;
  logic [ENERGY_W-1:0] blk_energy_r;
  logic [ENERGY_W-1:0] slope_energy_r;
  logic [  PAIR_W-1:0] pair_energy_r;

  assign rot_issue = p_state_r == P_ROT && rot_count_r < 5'(ROT_STEPS);

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r <= P_IDLE;
      blk_valid_r <= '0;
      blk_pair_valid_r <= 1'b0;
      blk_sq_valid_r <= '0;
    end else begin
      blk_valid_r <= {blk_valid_r[0], rot_issue && rot_phase_r != 2'd2};
      blk_pair_valid_r <= blk_valid_r[1] && blk_slope_r[1];
      blk_sq_valid_r <= {blk_sq_valid_r[1:0], blk_valid_r[1] || blk_pair_valid_r};
      case (p_state_r)
        P_IDLE:  if (i_start) p_state_r <= P_ROT;
        P_ROT:   if (rot_count_r == 5'(ROT_STEPS - 1)) p_state_r <= P_RWAIT;
        P_RWAIT: if (i_cordic_valid && rot_out_r == 4'(SUBS - 1)) p_state_r <= P_TNORM;
        P_TNORM: p_state_r <= P_TLOAD;
        P_TLOAD: p_state_r <= P_TWAIT;
        P_TWAIT: if (i_cordic_valid) p_state_r <= P_IDLE;
        default: p_state_r <= P_IDLE;
      endcase
    end
  end

  assign o_busy = p_state_r != P_IDLE;
  assign o_done = p_state_r == P_TWAIT && i_cordic_valid;

  // BLOCK ARRAYS
  // The load and step enables of the block arrays reach 3,072 flops, so
  // each word of each array has its own registered copy. busy copies the
  // post-processing busy state, step copies a P_ROT step that takes a word.
  // The first step comes with the start, because the register copy delays
  // it by one clock.
  logic block_busy_d, block_step_d;

  assign block_busy_d = i_hold;
  assign block_step_d = i_start ||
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
    assign o_seg_re[j] = block_r[0][2*j];
    assign o_seg_im[j] = block_r[1][2*j];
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

  assign front_re = block_r[0][0];
  assign front_im = block_r[1][0];
  assign front_mom_re = block_r[2][0];
  assign front_mom_im = block_r[3][0];

  // The negation of a rotated sum is taken at the width of the sum, where
  // -(-2^22) reads correctly as unsigned.
  function automatic logic [T_W-1:0] sum_magnitude(input logic signed [T_W-1:0] value);
    return value < 0 ? T_W'(-value) : T_W'(value);
  endfunction

  // ROTATION
  // Block j is centred 4 (nsub - 1 - 2j) symbols before the UW centre.
  // The words shift down by one per step and the angle moves by
  // -omega / 2 per block, so no index mux sits before the CORDIC or a
  // multiply. Each block takes three steps (D_j, E_j, then a free
  // slot in which the squarer takes D'_j + E'_j). The frequency step ends
  // with Omega / 2 on the CORDIC output, which gives the first angle.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      turns_r <= ((ANGLE_W + 2)'(i_cordic_angle) <<< 1) *
          (ANGLE_W + 2)'(signed'({1'b0, i_len[6:3]}) - 5'sd1);
      rot_count_r <= '0;
      rot_phase_r <= '0;
      rot_out_r <= '0;
      t_re_r <= '0;
      t_im_r <= '0;
    end
    if (rot_issue) begin
      if (rot_phase_r == 2'd0) begin
        turns_r <= turns_r - ((ANGLE_W + 2)'(i_omega) <<< 1);
      end
      rot_count_r <= rot_count_r + 1'b1;
      rot_phase_r <= rot_phase_r == 2'd2 ? 2'd0 : rot_phase_r + 1'b1;
    end

    // rotated blocks, issued on P_ROT steps and summed in P_ROT and P_RWAIT
    if ((p_state_r == P_ROT || p_state_r == P_RWAIT) && i_cordic_valid) begin
      t_re_r <= t_re_r + T_W'(i_cordic_x);
      t_im_r <= t_im_r + T_W'(i_cordic_y);
      rot_out_r <= rot_out_r + 1'b1;
    end

    if (p_state_r == P_TNORM) begin
      logic [5:0] top;
      top = msb_of(WIDE_W'(sum_magnitude(t_re_r) | sum_magnitude(t_im_r)));
      t_shift_r <= top > 6'd16 ? top - 6'd16 : 6'd0;
    end
    if (o_done) begin
      center_r <= i_cordic_angle;
      mag_r <= i_cordic_x;
    end
  end

  // blocks rotated by the CORDIC, then their sum in vectoring mode
  assign o_cordic_valid = p_state_r == P_TLOAD || (rot_issue && rot_phase_r == 2'd0);
  assign o_cordic_vector = p_state_r == P_TLOAD;
  assign o_cordic_x = p_state_r == P_TLOAD ? CORDIC_W'(t_re_r >>> t_shift_r) :
      CORDIC_W'(front_re >>> i_seg_shift);
  assign o_cordic_y = p_state_r == P_TLOAD ? CORDIC_W'(t_im_r >>> t_shift_r) :
      CORDIC_W'(front_im >>> i_seg_shift);
  assign o_cordic_angle = p_state_r == P_TLOAD ? '0 : ANGLE_W'(turns_r >>> 2);

  // SINC LOSS
  // Sinc loss of the blocks on the shared multiplier, whose product
  // arrives two steps after its operands.
  logic signed [15:0] omega_q16;
  logic [15:0] omega_q16_abs;

  assign omega_q16 = 16'(i_omega >>> 2);
  assign omega_q16_abs = unsigned'(omega_q16 < 0 ? -omega_q16 : omega_q16);

  always_comb begin
    o_mul_valid = 1'b0;
    o_mul_a = '0;
    o_mul_b = '0;
    if (p_state_r == P_ROT) begin
      case (rot_count_r)
        5'd0: begin
          o_mul_valid = 1'b1;
          o_mul_a = MUL_W'(omega_q16_abs);
          o_mul_b = MUL_W'(omega_q16_abs);
        end
        // 1 + (8 pi f)^2 (1 - 1/64) / 6 with f = omega / 2^20
        5'd2: begin
          o_mul_valid = 1'b1;
          o_mul_a = MUL_W'(i_product[31:8]);
          o_mul_b = MUL_W'(1658);
        end
        // 1 / g^2 = 1 - 2x + 4.75 x^2 for the derotated blocks, x = sinc_gain - 1
        5'd5: begin
          o_mul_valid = 1'b1;
          o_mul_a = MUL_W'(sinc_gain_r[15:0]);
          o_mul_b = MUL_W'(sinc_gain_r[15:0]);
        end
        5'd7: begin
          o_mul_valid = 1'b1;
          o_mul_a = MUL_W'(i_product[31:8]);
          o_mul_b = MUL_W'(152);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (p_state_r == P_ROT && rot_count_r == 5'd4) begin
      sinc_gain_r <= 17'(65536 + (i_product >> 20));
    end
    if (p_state_r == P_ROT && rot_count_r == 5'd9) begin
      gain_sq_r <= GAIN_SQ_W'(18'(65536) - (18'(sinc_gain_r[15:0]) << 1) + 18'(i_product >> 13));
    end
  end

  // COHERENT ENERGY OF THE BLOCKS
  // Each block is derotated to first order with its moment sum M_j, as
  // D'_j = D_j - j (omega / 2) M_j. Without it the signal-noise cross term
  // inside a block grows with f sqrt(Es/N0) and swamps the noise at 20 dB.
  // The slope sums E_j follow their blocks through the same derotation
  // and squarer, and sum Re(D'_j conj(E'_j)) is taken from the squares of
  // D'_j, E'_j and D'_j + E'_j, so the fit needs no multiplier of its own.
  always_ff @(posedge i_clk) begin
    blk_slope_r <= {blk_slope_r[0], rot_phase_r == 2'd1};
    if (rot_issue && rot_phase_r != 2'd2) begin
      logic signed [CROSS_W-1:0] factor;
      logic signed [CROSS_W-1:0] cross_re;
      logic signed [CROSS_W-1:0] cross_im;
      factor   = CROSS_W'(i_omega_pi);
      cross_re = CROSS_W'(front_mom_im) * factor;
      cross_im = CROSS_W'(front_mom_re) * factor;
      blk_cross_re_r <= ACC_W'(cross_re >>> 22);
      blk_cross_im_r <= ACC_W'(cross_im >>> 22);
      blk_sum_re_r   <= front_re;
      blk_sum_im_r   <= front_im;
    end
    if (blk_valid_r[0]) begin
      blk_derot_re_r <= (ACC_W + 1)'(blk_sum_re_r) + (ACC_W + 1)'(blk_cross_re_r);
      blk_derot_im_r <= (ACC_W + 1)'(blk_sum_im_r) - (ACC_W + 1)'(blk_cross_im_r);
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
      blk_sq_re_r   <= BLOCK_SQ_W'(blk_mag_re_r) * BLOCK_SQ_W'(blk_mag_re_r);
      blk_sq_im_r   <= BLOCK_SQ_W'(blk_mag_im_r) * BLOCK_SQ_W'(blk_mag_im_r);
      blk_kind_r[1] <= blk_kind_r[0];
    end
    if (blk_sq_valid_r[1]) begin
      blk_sq_r <= ENERGY_W'(blk_sq_re_r) + ENERGY_W'(blk_sq_im_r);
      blk_kind_r[2] <= blk_kind_r[1];
    end
    if (i_start) begin
      blk_energy_r   <= '0;
      slope_energy_r <= '0;
      pair_energy_r  <= '0;
    end else if (blk_sq_valid_r[2]) begin
      case (blk_kind_r[2])
        2'd0: blk_energy_r <= blk_energy_r + blk_sq_r;
        2'd1: slope_energy_r <= slope_energy_r + blk_sq_r;
        default: pair_energy_r <= pair_energy_r + PAIR_W'(blk_sq_r);
      endcase
    end
  end

  assign o_center = center_r;
  assign o_magnitude = mag_r;
  assign o_t_shift = t_shift_r;
  assign o_sinc_gain = sinc_gain_r;
  assign o_gain_sq = gain_sq_r;
  assign o_block_energy = blk_energy_r;
  assign o_slope_energy = slope_energy_r;
  assign o_pair_energy = pair_energy_r;

  logic unused_len;
  assign unused_len = ^i_len[2:0];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> p_state_r == P_IDLE)
  else $error("rotation step started while busy");

  a_done_ends_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> p_state_r == P_IDLE)
  else $error("rotation step went on after its end");

  a_blocks_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> block_busy_q[0][0])
  else $error("block arrays open for a load during the rotation");

  a_block_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_step_q[0][0] == (p_state_r == P_ROT && rot_count_r < 5'(ROT_STEPS - 1) && rot_phase_r != 2'd2))
  else $error("block array step copy differs from the state");

  a_energies_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_sq_valid_r[2] |-> p_state_r inside {P_ROT, P_RWAIT})
  else $error("block energy still summed after the block rotation");

  a_cordic_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cordic_valid && o_busy |-> p_state_r inside {P_ROT, P_RWAIT, P_TWAIT})
  else $error("CORDIC result outside a rotation wait");

  // WORD BOUNDS
  // Each is checked on the full-width value before it is stored, and each
  // addition to an energy is checked, because a wrapped sum could end below
  // its bound.
  logic   operands_in_bound;
  logic   derotated_in_bound;
  logic   pair_in_bound;
  logic   magnitude_in_bound;
  logic   square_in_bound;
  logic   energy_in_bound;
  longint energy_sum;

  assign operands_in_bound = in_bound(
      longint'(front_re), BLOCK_MAX
  ) && in_bound(
      longint'(front_im), BLOCK_MAX
  ) && in_bound(
      longint'(front_mom_re), MOMENT_MAX
  ) && in_bound(
      longint'(front_mom_im), MOMENT_MAX
  ) && in_bound(
      longint'(i_omega_pi), OMEGA_PI_MAX
  );
  assign derotated_in_bound = in_bound(
      longint'(blk_derot_re_r), DEROT_MAX
  ) && in_bound(
      longint'(blk_derot_im_r), DEROT_MAX
  );
  assign pair_in_bound = in_bound(
      longint'(blk_keep_re_r) + longint'(blk_derot_re_r), PAIR_MAX
  ) && in_bound(
      longint'(blk_keep_im_r) + longint'(blk_derot_im_r), PAIR_MAX
  );
  assign magnitude_in_bound = longint'(blk_mag_re_r) <= PAIR_MAX && longint'(blk_mag_im_r) <= PAIR_MAX;
  assign square_in_bound = longint'(blk_sq_re_r) + longint'(blk_sq_im_r) <= SQUARE_MAX;
  assign energy_sum = longint'(blk_sq_r) + (blk_kind_r[2] == 2'd0 ? longint'(blk_energy_r) :
      blk_kind_r[2] == 2'd1 ? longint'(slope_energy_r) : longint'(pair_energy_r));
  assign energy_in_bound = energy_sum <= (blk_kind_r[2] == 2'd2 ? PAIR_ENERGY_MAX : ENERGY_MAX);

  a_block_operands_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rot_issue && rot_phase_r != 2'd2 |-> operands_in_bound)
  else $error("block sum, moment or pi omega beyond its bound");

  a_derotated_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_valid_r[1] |-> derotated_in_bound)
  else $error("derotated block beyond its bound");

  a_pair_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      blk_valid_r[1] && blk_slope_r[1] |-> pair_in_bound)
  else $error("D'_j + E'_j beyond its bound");

  a_magnitude_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_sq_valid_r[0] |-> magnitude_in_bound)
  else $error("squarer operand beyond its bound");

  a_square_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_sq_valid_r[1] |-> square_in_bound)
  else $error("block energy beyond its bound");

  a_energies_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blk_sq_valid_r[2] |-> energy_in_bound)
  else $error("summed block energies beyond their bounds");
`endif

endmodule
