// Input conditioning: DC offset removal and band power meter.
module sd_fe
  import sd_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  adc_t           i_adc_i,
    input  adc_t           i_adc_q,
    input  fe_cfg_t        i_cfg,
    output logic           o_valid,
    output cplx_t          o_data,
    output logic    [31:0] o_power,
    output logic           o_power_ready,
    output cplx_t          o_dc
);

  localparam int unsigned RAILS = 2;
  localparam int unsigned ADC_SHIFT = SAMPLE_W - ADC_W;  // ADC bits at the top of the sample
  localparam int unsigned DC_FRAC = 16;
  localparam int unsigned DC_W = SAMPLE_W + DC_FRAC;
  localparam int unsigned ROUNDED_W = SAMPLE_W + 1;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SHIFT_MIN = 4;
  localparam int unsigned LOG2_W = 5;
  localparam int unsigned LOG2_MIN = 4;
  localparam int unsigned LOG2_MAX = 20;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;  // (-2^15)^2 = 2^30
  localparam int unsigned ENERGY_W = SQUARE_W + 1;
  localparam int unsigned SUM_W = ENERGY_W + LOG2_MAX;
  localparam int unsigned MEAN_W = 32;

  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  localparam rounded_t SAMPLE_MAX = rounded_t'((1 << (SAMPLE_W - 1)) - 1);
  localparam rounded_t SAMPLE_MIN = -rounded_t'(1 << (SAMPLE_W - 1));

  // INPUT REGISTER
  // Settings are taken with the ADC sample, so a change applies from the
  // sample presented in the same clock.
  logic in_valid_r;
  sample_t in_sample_r[RAILS];
  logic [SHIFT_W-1:0] shift_r;
  logic freeze_r;
  logic [LOG2_W-1:0] log2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      shift_r <= SHIFT_W'(SHIFT_MIN);
      freeze_r <= 1'b0;
      log2_r <= LOG2_W'(LOG2_MIN);
    end else begin
      in_valid_r <= 1'b1;
      shift_r <= (i_cfg.dc_shift < SHIFT_W'(SHIFT_MIN)) ? SHIFT_W'(SHIFT_MIN) : i_cfg.dc_shift;
      freeze_r <= i_cfg.dc_freeze;
      if (i_cfg.power_log2 < LOG2_W'(LOG2_MIN)) begin
        log2_r <= LOG2_W'(LOG2_MIN);
      end else if (i_cfg.power_log2 > LOG2_W'(LOG2_MAX)) begin
        log2_r <= LOG2_W'(LOG2_MAX);
      end else begin
        log2_r <= i_cfg.power_log2;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    in_sample_r[0] <= {i_adc_i, {ADC_SHIFT{1'b0}}};
    in_sample_r[1] <= {i_adc_q, {ADC_SHIFT{1'b0}}};
  end

  // DC LOOP
  // dc += (x*2^16 - dc) >>> s is computed as dc + ~(dc >>> s) + x*2^(16-s)
  // plus one when the s bits shifted out of dc are zero. The x term is exact,
  // so this equals the floor of the difference and leaves one carry-propagate
  // add in the loop.
  dc_t dc_r[RAILS];
  dc_t dc_nxt[RAILS];
  rounded_t dc_rounded_r[RAILS];
  sample_t delayed_r[RAILS];
  logic delayed_valid_r;
  logic [LOG2_W-1:0] delayed_log2_r;

  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      dc_t  input_term;
      dc_t  decay_term;
      logic exact;
      input_term = dc_t'(in_sample_r[r]) <<< (DC_FRAC - int'(shift_r));
      decay_term = ~(dc_r[r] >>> shift_r);
      exact = (dc_r[r] & ((dc_t'(1) <<< shift_r) - dc_t'(1))) == '0;
      dc_nxt[r] = dc_r[r] + decay_term + input_term + dc_t'(exact);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RAILS; r++) begin
        dc_r[r] <= '0;
      end
    end else if (in_valid_r && !freeze_r) begin
      dc_r <= dc_nxt;
    end
  end

  // The output uses the estimate from before this sample's update.
  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      for (int r = 0; r < RAILS; r++) begin
        dc_rounded_r[r] <= rounded_t'(dc_r[r] >>> DC_FRAC) + rounded_t'(dc_r[r][DC_FRAC-1]);
        delayed_r[r] <= in_sample_r[r];
      end
      delayed_log2_r <= log2_r;
    end
  end

  // OUTPUT
  rounded_t difference[RAILS];
  sample_t  corrected [RAILS];

  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      difference[r] = rounded_t'(delayed_r[r]) - dc_rounded_r[r];
      if (difference[r] > SAMPLE_MAX) begin
        corrected[r] = SAMPLE_MAX[SAMPLE_W-1:0];
      end else if (difference[r] < SAMPLE_MIN) begin
        corrected[r] = SAMPLE_MIN[SAMPLE_W-1:0];
      end else begin
        corrected[r] = difference[r][SAMPLE_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delayed_valid_r <= 1'b0;
      o_valid <= 1'b0;
    end else begin
      delayed_valid_r <= in_valid_r;
      o_valid <= delayed_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (delayed_valid_r) begin
      o_data.re <= corrected[0];
      o_data.im <= corrected[1];
    end
  end

  // The reported estimate is the one after the sample on o_data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dc <= '0;
    end else if (delayed_valid_r) begin
      o_dc.re <= dc_r[0][DC_W-1-:SAMPLE_W];
      o_dc.im <= dc_r[1][DC_W-1-:SAMPLE_W];
    end
  end

  // POWER METER
  logic [LOG2_W-1:0] output_log2_r;
  logic [SQUARE_W-1:0] square_r[RAILS];
  logic square_valid_r;
  logic [LOG2_W-1:0] square_log2_r;
  logic [ENERGY_W-1:0] energy_r;
  logic energy_valid_r;
  logic [LOG2_W-1:0] energy_log2_r;

  always_ff @(posedge i_clk) begin
    if (delayed_valid_r) begin
      output_log2_r <= delayed_log2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_valid) begin
      square_r[0]   <= SQUARE_W'(o_data.re * o_data.re);
      square_r[1]   <= SQUARE_W'(o_data.im * o_data.im);
      square_log2_r <= output_log2_r;
    end
    if (square_valid_r) begin
      energy_r <= ENERGY_W'(square_r[0]) + ENERGY_W'(square_r[1]);
      energy_log2_r <= square_log2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_valid_r <= 1'b0;
      energy_valid_r <= 1'b0;
    end else begin
      square_valid_r <= o_valid;
      energy_valid_r <= square_valid_r;
    end
  end

  // WINDOW
  // The window length is taken from the setting that came with its first sample.
  logic [LOG2_MAX-1:0] count_r;
  logic [LOG2_W-1:0] window_log2_r;
  logic [SUM_W-1:0] sum_r;
  logic [SUM_W-1:0] total_r;
  logic [LOG2_W-1:0] total_log2_r;
  logic total_valid_r;
  logic window_start;
  logic [LOG2_W-1:0] window_log2;
  logic [SUM_W-1:0] sum_nxt;
  logic window_end;

  assign window_start = count_r == '0;
  assign window_log2 = window_start ? energy_log2_r : window_log2_r;
  assign sum_nxt = (window_start ? '0 : sum_r) + SUM_W'(energy_r);
  assign window_end = count_r == LOG2_MAX'((64'd1 << window_log2) - 64'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      window_log2_r <= LOG2_W'(LOG2_MIN);
      sum_r <= '0;
      total_valid_r <= 1'b0;
    end else begin
      total_valid_r <= energy_valid_r && window_end;
      if (energy_valid_r) begin
        sum_r <= sum_nxt;
        window_log2_r <= window_log2;
        count_r <= window_end ? '0 : count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (energy_valid_r && window_end) begin
      total_r <= sum_nxt;
      total_log2_r <= window_log2;
    end
  end

  // The mean of values up to 2^31 never exceeds 32 bits, so no clamp is needed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_power <= '0;
      o_power_ready <= 1'b0;
    end else begin
      o_power_ready <= total_valid_r;
      if (total_valid_r) begin
        o_power <= MEAN_W'(total_r >> total_log2_r);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid && !o_power_ready);
  a_valid_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |=> o_valid);
  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_power_ready |=> !o_power_ready);
  a_window_log2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_log2_r >= LOG2_W'(LOG2_MIN) && window_log2_r <= LOG2_W'(LOG2_MAX));
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !window_start |-> (64'(count_r) >> window_log2_r) == 0);
  a_mean_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      total_valid_r |-> (total_r >> total_log2_r) <= SUM_W'(64'd1 << 31));
`endif

endmodule
