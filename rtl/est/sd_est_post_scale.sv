// Es/N0, LLR scale and metric from the logarithms of the estimates.
module sd_est_post_scale
  import sd_est_post_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_start,
    output logic            o_busy,
    output logic            o_done,
    input  logic     [ 6:0] i_len,
    input  logic            i_llr6,
    input  log_t            i_log_amp,
    input  log_t            i_log_noise,
    input  log_t            i_log_peak,
    input  log_t            i_log_power,
    output logic            o_mul_valid,
    output operand_t        o_mul_a,
    output operand_t        o_mul_b,
    output logic     [15:0] o_llr_mant,
    output logic     [ 4:0] o_llr_exp,
    output logic     [15:0] o_metric
);

  import sd_est_lut::*;

  typedef enum logic [1:0] {
    P_IDLE,
    P_SCALE,
    P_EXP
  } p_state_e;

  p_state_e p_state_r;
  logic signed [LOG_W+2:0] llr_log_r, metric_log_r;
  logic [15:0] llr_mant_r;
  logic [ 4:0] llr_exp_r;
  logic [15:0] metric_r;

  function automatic log_t dof_log(input logic [6:0] length);
    case (length)
      7'd32:   return LOG_W'(56);
      7'd48:   return LOG_W'(54);
      default: return LOG_W'(53);
    endcase
  endfunction

  function automatic log_t log_length(input logic [6:0] length);
    case (length)
      7'd32:   return LOG_W'(1280);
      7'd48:   return LOG_W'(1430);
      default: return LOG_W'(1536);
    endcase
  endfunction

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r <= P_IDLE;
    end else begin
      case (p_state_r)
        P_IDLE:  if (i_start) p_state_r <= P_SCALE;
        P_SCALE: p_state_r <= P_EXP;
        P_EXP:   p_state_r <= P_IDLE;
        default: p_state_r <= P_IDLE;
      endcase
    end
  end

  assign o_busy = p_state_r != P_IDLE;
  assign o_done = p_state_r == P_EXP;

  // LOG DOMAIN
  // dB = 10 log10(2) log2, 49321 in 1.14, on the shared multiplier
  logic signed [LOG_W+2:0] ratio;

  assign ratio = signed'((LOG_W + 3)'(i_log_amp)) + signed'((LOG_W + 3)'(log_length(
      i_len
  ))) - signed'((LOG_W + 3)'(i_log_noise)) - signed'((LOG_W + 3)'(dof_log(
      i_len
  )));
  assign o_mul_valid = p_state_r == P_SCALE;
  assign o_mul_a = MUL_W'(ratio);
  assign o_mul_b = MUL_W'(49321);

  always_ff @(posedge i_clk) begin
    if (p_state_r == P_SCALE) begin
      llr_log_r <= signed'((LOG_W + 3)'(i_log_amp >> 1)) + signed'((LOG_W + 3)'(log_length(
          i_len
      ))) + (LOG_W + 3)'(5 * 256) - signed'((LOG_W + 3)'(dof_log(
          i_len
      ))) - signed'((LOG_W + 3)'(i_log_noise)) + (i_llr6 ? (LOG_W + 3)'(512) : '0);
      metric_log_r <= signed'((LOG_W + 3)'(i_log_peak)) - signed'((LOG_W + 3)'(i_log_power)) +
          (LOG_W + 3)'(7 * 256);
    end
  end

  // EXPONENTS
  always_ff @(posedge i_clk) begin
    if (p_state_r == P_EXP) begin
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
  end

  assign o_llr_mant = llr_mant_r;
  assign o_llr_exp  = llr_exp_r;
  assign o_metric   = metric_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> p_state_r == P_IDLE)
  else $error("scale step started while busy");

  a_done_ends_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> p_state_r == P_IDLE)
  else $error("scale step went on after its end");
`endif

endmodule
