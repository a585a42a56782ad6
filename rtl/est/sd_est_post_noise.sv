// Logarithms of the estimates and the slope fit of the noise in the log domain.
module sd_est_post_noise
  import sd_pkg::*;
  import sd_est_pkg::*;
  import sd_est_post_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_start,
    output logic                 o_busy,
    output logic                 o_done,
    input  logic  [        47:0] i_amp_sq,
    input  logic  [        47:0] i_fit_num,      // abs(b1)
    input  logic  [        47:0] i_fit_den,      // b2
    input  logic                 i_fit_ok,
    input  wide_t                i_noise,        // (L - L/8) N0, 8 fraction bits
    input  logic  [METRIC_W-1:0] i_metric_peak,
    input  logic  [ POWER_W-1:0] i_power,
    output log_t                 o_log_amp,
    output log_t                 o_log_peak,
    output log_t                 o_log_power,
    output log_t                 o_log_noise
);

  import sd_est_lut::*;

  localparam logic signed [LOG_W+2:0] CORR_SHIFT_MAX = (LOG_W + 3)'(WIDE_W - 18);
  localparam int unsigned LOG_ISSUES = 5;

  typedef enum logic [3:0] {
    P_IDLE,
    P_LOG,
    P_LWAIT,
    P_CORR1,
    P_CORR2,
    P_CORR3,
    P_CORR4,
    P_NLOG,
    P_NWAIT
  } p_state_e;

  p_state_e p_state_r;
  logic [2:0] log_issue_r;
  logic [2:0] log_count_r;
  logic log_in_valid;
  logic [47:0] log_in;
  logic log_out_valid;
  log_t log_out;
  log_t log_amp_r, log_num_r, log_den_r, log_peak_r, log_power_r, log_noise_r;
  logic signed [LOG_W+2:0] corr_log_r;
  logic corr_ok_r;
  wide_t corr_r;  // num^2 / den, 8 fraction bits
  wide_t noise_fit_r;
  logic [47:0] noise_in_r;  // noise as the logarithm reads it

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r   <= P_IDLE;
      log_issue_r <= '0;
    end else begin
      log_issue_r <= p_state_r == P_LOG ? log_issue_r + 1'b1 : '0;
      case (p_state_r)
        P_IDLE:  if (i_start) p_state_r <= P_LOG;
        P_LOG:   if (log_issue_r == 3'(LOG_ISSUES - 1)) p_state_r <= P_LWAIT;
        P_LWAIT: if (log_out_valid && log_count_r == 3'(LOG_ISSUES - 1)) p_state_r <= P_CORR1;
        P_CORR1: p_state_r <= P_CORR2;
        P_CORR2: p_state_r <= P_CORR3;
        P_CORR3: p_state_r <= P_CORR4;
        P_CORR4: p_state_r <= P_NLOG;
        P_NLOG:  p_state_r <= P_NWAIT;
        P_NWAIT: if (log_out_valid) p_state_r <= P_IDLE;
        default: p_state_r <= P_IDLE;
      endcase
    end
  end

  assign o_busy = p_state_r != P_IDLE;
  assign o_done = p_state_r == P_NWAIT && log_out_valid;

  // LOGARITHMS
  always_comb begin
    log_in_valid = p_state_r == P_LOG || p_state_r == P_NLOG;
    if (p_state_r == P_NLOG) begin
      log_in = noise_in_r;
    end else begin
      case (log_issue_r)
        3'd0: log_in = i_amp_sq;
        3'd1: log_in = i_fit_num;
        3'd2: log_in = i_fit_den;
        3'd3: log_in = 48'(i_metric_peak);
        default: log_in = 48'(i_power);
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

  // logarithms return in issue order
  always_ff @(posedge i_clk) begin
    if (i_start) begin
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
  end

  // SLOPE FIT
  // num^2 / den in the log domain, then taken from the noise
  always_ff @(posedge i_clk) begin
    case (p_state_r)
      P_CORR1: begin
        corr_log_r <= signed'((LOG_W + 3)'(log_num_r) <<< 1) - signed'((LOG_W + 3)'(log_den_r));
        corr_ok_r  <= i_fit_ok;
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
      P_CORR3: noise_fit_r <= i_noise - corr_r;
      P_CORR4: noise_in_r <= noise_fit_r <= 0 ? 48'd1 : 48'(noise_fit_r);
      default: ;
    endcase
  end

  assign o_log_amp   = log_amp_r;
  assign o_log_peak  = log_peak_r;
  assign o_log_power = log_power_r;
  assign o_log_noise = log_noise_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> p_state_r == P_IDLE)
  else $error("noise step started while busy");

  a_done_ends_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> p_state_r == P_IDLE)
  else $error("noise step went on after its end");

  a_log_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      log_out_valid |-> p_state_r inside {P_LOG, P_LWAIT, P_NWAIT})
  else $error("logarithm returned outside a wait for it");
`endif

endmodule
