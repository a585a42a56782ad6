// Amplitude, phases and noise energy of the UW, one product per step.
module sd_est_post_amplitude
  import sd_est_pkg::*;
  import sd_est_post_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    output logic                        o_busy,
    output logic                        o_done,
    input  logic        [          6:0] i_len,
    input  logic        [    POW_W-1:0] i_pow,
    input  logic signed [      POW_W:0] i_zs,
    input  logic        [    POW_W-1:0] i_ss,
    input  angle_t                      i_omega,
    input  logic        [          5:0] i_seg_shift,
    input  angle_t                      i_center,
    input  cdata_t                      i_magnitude,
    input  logic        [          5:0] i_t_shift,
    input  logic        [         16:0] i_sinc_gain,      // 1.16
    input  logic        [GAIN_SQ_W-1:0] i_gain_sq,        // 1/g^2, 1.16
    input  logic        [ ENERGY_W-1:0] i_block_energy,
    input  logic        [ ENERGY_W-1:0] i_slope_energy,
    input  logic        [   PAIR_W-1:0] i_pair_energy,
    output logic                        o_mul_valid,
    output operand_t                    o_mul_a,
    output operand_t                    o_mul_b,
    input  product_t                    i_product,
    output logic signed [         15:0] o_omega_q16,
    output logic signed [         15:0] o_phase,
    output logic signed [         15:0] o_phase_payload,
    output logic        [         23:0] o_amplitude,      // 20.4, sinc loss removed
    output logic        [         47:0] o_amp_sq,         // 40.8
    output wide_t                       o_noise,          // (L - L/8) N0, 8 fraction bits
    output logic        [         47:0] o_fit_num,        // abs(b1)
    output logic        [         47:0] o_fit_den,        // b2
    output logic                        o_fit_ok
);

  localparam int unsigned LAST_STEP = 8;

  typedef enum logic {
    P_IDLE,
    P_AMP
  } p_state_e;

  p_state_e p_state_r;
  logic [3:0] amp_step_r;
  logic [23:0] amp_r;  // 20.4
  logic [23:0] amp_c_r;  // 20.4
  logic [47:0] amp_sq_r;
  wide_t noise_r;
  logic [ENERGY_W+GAIN_SQ_W-23:0] coherent_hi_r;  // upper energy bits times 1/g^2
  wide_t coherent_r;  // energy over g^2, 4 fraction bits
  logic signed [15:0] omega_q16_r, center_q16_r;
  logic signed [15:0] back_round_r, ahead_round_r;
  logic signed [15:0] phase_r, phase_payload_r;

  // Slope fit of the noise
  logic signed [PAIR_W:0] pair_less_r;  // abs(D' + E')^2 less abs(D')^2
  logic signed [PAIR_W:0] dot_twice_r;  // 2 sum of Re(D'_j conj(E'_j))
  logic signed [POW_W+1:0] fit_num_r;  // Re(z conj(s)) left after the blocks
  logic signed [POW_W+1:0] fit_den_r;  // abs(s)^2 left after the blocks
  logic [47:0] fit_num_mag_r;
  logic [47:0] fit_den_pos_r;
  logic fit_ok_r;

  // amplitude scale 1 / (sqrt(2) L K^2), K the CORDIC gain
  function automatic logic [17:0] amp_scale(input logic [6:0] length);
    case (length)
      7'd32:   return 18'd136708;
      7'd48:   return 18'd91139;
      default: return 18'd68354;
    endcase
  endfunction

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r <= P_IDLE;
    end else begin
      case (p_state_r)
        P_IDLE:  if (i_start) p_state_r <= P_AMP;
        P_AMP:   if (amp_step_r == 4'(LAST_STEP)) p_state_r <= P_IDLE;
        default: p_state_r <= P_IDLE;
      endcase
    end
  end

  assign o_busy = p_state_r != P_IDLE;
  assign o_done = p_state_r == P_AMP && amp_step_r == 4'(LAST_STEP);

  // OPERANDS
  // Amplitude and noise, one product per step on the shared multiplier.
  // The energy is multiplied by 1/g^2 in two halves of 22 bits.
  always_comb begin
    o_mul_valid = p_state_r == P_AMP;
    case (amp_step_r)
      4'd0: begin
        o_mul_a = MUL_W'(unsigned'(i_magnitude));
        o_mul_b = MUL_W'(amp_scale(i_len));
      end
      4'd1: begin
        o_mul_a = MUL_W'(i_block_energy[ENERGY_W-1:22]);
        o_mul_b = MUL_W'(i_gain_sq);
      end
      4'd2: begin
        o_mul_a = MUL_W'(i_block_energy[21:0]);
        o_mul_b = MUL_W'(i_gain_sq);
      end
      4'd3: begin
        o_mul_a = MUL_W'(amp_r);
        o_mul_b = MUL_W'(i_sinc_gain);
      end
      // phase turned back to the first UW symbol and on to the payload
      4'd4: begin
        o_mul_a = MUL_W'(omega_q16_r);
        o_mul_b = MUL_W'(i_len - 1'b1);
      end
      4'd5: begin
        o_mul_a = MUL_W'(omega_q16_r);
        o_mul_b = MUL_W'(i_len + 1'b1);
      end
      4'd6: begin
        o_mul_a = MUL_W'(amp_c_r);
        o_mul_b = MUL_W'(amp_c_r);
      end
      default: begin
        o_mul_valid = 1'b0;
        o_mul_a = '0;
        o_mul_b = '0;
      end
    endcase
  end

  // PRODUCTS AND SUMS
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      amp_step_r <= '0;
    end
    if (p_state_r == P_AMP) begin
      amp_step_r <= amp_step_r + 1'b1;
      case (amp_step_r)
        4'd0: begin
          omega_q16_r <= 16'((i_omega + angle_t'(2)) >>> 2);
          center_q16_r <= 16'((i_center + angle_t'(2)) >>> 2);
          pair_less_r <= signed'((PAIR_W + 1)'(i_pair_energy)) - signed'((PAIR_W + 1)'(i_block_energy));
        end
        4'd1: begin
          dot_twice_r <= pair_less_r - signed'((PAIR_W + 1)'(i_slope_energy));
          fit_den_r   <= signed'((POW_W + 2)'(i_ss)) - signed'((POW_W + 2)'(i_slope_energy >> 4));
        end
        4'd2: begin
          logic [5:0] total;
          total = i_seg_shift + i_t_shift;
          amp_r <= total >= 6'd20 ? 24'(i_product[39:0] << (total - 6'd20)) :
              24'(i_product[39:0] >> (6'd20 - total));
          fit_num_r <= (POW_W + 2)'(i_zs) - (POW_W + 2)'(dot_twice_r >>> 5);
        end
        4'd3: begin
          coherent_hi_r <= (ENERGY_W + GAIN_SQ_W - 22)'(i_product);
          fit_num_mag_r <= 48'(unsigned'(fit_num_r < 0 ? -fit_num_r : fit_num_r));
          fit_den_pos_r <= 48'(fit_den_r);
          fit_ok_r <= fit_den_r > 0 && fit_num_r != 0;
        end
        4'd4: begin
          coherent_r <= (WIDE_W'(coherent_hi_r) << 10) + WIDE_W'(i_product[39:12]);
        end
        4'd5: begin
          amp_c_r <= 24'(i_product >> 16);
          // The noise is taken from the block energies rather than from L a^2,
          // because an amplitude error enters L a^2 multiplied by the SNR.
          noise_r <= (WIDE_W'(i_pow) << 8) - coherent_r;
        end
        4'd6: begin
          back_round_r <= 16'((i_product + PRODUCT_W'(16)) >>> 5);
        end
        4'd7: begin
          ahead_round_r <= 16'((i_product + PRODUCT_W'(16)) >>> 5);
          phase_r <= center_q16_r - back_round_r;
        end
        4'd8: begin
          amp_sq_r <= 48'(i_product);
          phase_payload_r <= center_q16_r + ahead_round_r;
        end
        default: ;
      endcase
    end
  end

  assign o_omega_q16 = omega_q16_r;
  assign o_phase = phase_r;
  assign o_phase_payload = phase_payload_r;
  assign o_amplitude = amp_c_r;
  assign o_amp_sq = amp_sq_r;
  assign o_noise = noise_r;
  assign o_fit_num = fit_num_mag_r;
  assign o_fit_den = fit_den_pos_r;
  assign o_fit_ok = fit_ok_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> p_state_r == P_IDLE)
  else $error("amplitude step started while busy");

  a_done_ends_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> p_state_r == P_IDLE)
  else $error("amplitude step went on after its end");

  // fit numerator, checked on the full-width value before it is stored
  logic fit_num_in_bound;

  assign fit_num_in_bound = in_bound(
      longint'(i_zs), ZS_MAX
  ) && in_bound(
      longint'(dot_twice_r), DOT_MAX
  ) && in_bound(
      longint'(i_zs) - (longint'(dot_twice_r) >>> 5), FIT_NUM_MAX
  );

  a_fit_num_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p_state_r == P_AMP && amp_step_r == 4'd2 |-> fit_num_in_bound)
  else $error("fit numerator or its operands beyond their bounds");
`endif

endmodule
