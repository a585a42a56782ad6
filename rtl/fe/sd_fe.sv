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
  localparam int unsigned DIFF_W = DC_W + 1;
  localparam int unsigned ROUNDED_W = SAMPLE_W + 1;
  localparam int unsigned BLOCK_LOG2 = 8;  // samples per loop update
  localparam int unsigned BLOCK_SUM_W = ADC_W + BLOCK_LOG2;
  localparam int unsigned SUM_SHIFT = DC_W - BLOCK_SUM_W;  // block sum to the estimate's scale
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SHIFT_MIN = BLOCK_LOG2;
  localparam int unsigned SHIFT_MAX = 24;
  localparam int unsigned GEAR_MAX = SHIFT_MAX - SHIFT_MIN;
  localparam int unsigned GEAR_W = $clog2(GEAR_MAX + 1);
  localparam int unsigned DWELL_W = GEAR_MAX;
  localparam int unsigned LOG2_W = 5;
  localparam int unsigned LOG2_MIN = 4;
  localparam int unsigned LOG2_MAX = 20;
  localparam int unsigned SQUARE_W = 2 * SAMPLE_W - 1;  // (-2^15)^2 = 2^30
  localparam int unsigned ENERGY_W = SQUARE_W + 1;
  localparam int unsigned SUM_W = ENERGY_W + LOG2_MAX;
  localparam int unsigned MEAN_W = 32;

  typedef logic signed [DC_W-1:0] dc_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [BLOCK_SUM_W-1:0] block_sum_t;
  typedef logic signed [ROUNDED_W-1:0] rounded_t;

  localparam rounded_t SAMPLE_MAX = rounded_t'((1 << (SAMPLE_W - 1)) - 1);
  localparam rounded_t SAMPLE_MIN = -rounded_t'(1 << (SAMPLE_W - 1));

  // INPUT REGISTER
  // Settings are taken with the ADC sample, so a change applies from the
  // sample presented in the same clock.
  logic in_valid_r;
  adc_t in_adc_r[RAILS];
  logic [SHIFT_W-1:0] shift_r;
  logic freeze_r;
  logic [LOG2_W-1:0] log2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      shift_r <= SHIFT_W'(SHIFT_MAX);
      freeze_r <= 1'b0;
      log2_r <= LOG2_W'(LOG2_MIN);
    end else begin
      in_valid_r <= 1'b1;
      if (i_cfg.dc_shift < SHIFT_W'(SHIFT_MIN)) begin
        shift_r <= SHIFT_W'(SHIFT_MIN);
      end else if (i_cfg.dc_shift > SHIFT_W'(SHIFT_MAX)) begin
        shift_r <= SHIFT_W'(SHIFT_MAX);
      end else begin
        shift_r <= i_cfg.dc_shift;
      end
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
    in_adc_r[0] <= i_adc_i;
    in_adc_r[1] <= i_adc_q;
  end

  // BLOCK SUMS
  // The loop is updated once per block of 2^BLOCK_LOG2 samples with the
  // block's sum, so each step below needs a single add. The accumulator
  // still holds the sum in the clock after the block's last sample, where
  // the next block starts from zero.
  logic [BLOCK_LOG2-1:0] block_count_r;
  block_sum_t accumulator_r[RAILS];
  block_sum_t accumulator_nxt[RAILS];
  logic block_valid_r;
  logic [GEAR_W-1:0] block_target_r;

  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      accumulator_nxt[r] = ((block_count_r == '0) ? '0 : accumulator_r[r])
          + BLOCK_SUM_W'(in_adc_r[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      block_count_r  <= '0;
      block_valid_r  <= 1'b0;
      block_target_r <= '0;
    end else begin
      block_valid_r <= 1'b0;
      if (in_valid_r) begin
        block_count_r <= block_count_r + 1'b1;
        if (block_count_r == '1 && !freeze_r) begin
          block_valid_r  <= 1'b1;
          block_target_r <= GEAR_W'(shift_r - SHIFT_W'(SHIFT_MIN));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    accumulator_r <= accumulator_nxt;
  end

  // DC LOOP
  // dc += floor((sum * 2^SUM_SHIFT - dc) / 2^gear), one add per clock. The
  // gear starts at 0 after reset, so the first block's mean is taken whole,
  // and climbs by one after 2^gear updates until it reaches DC_SHIFT minus
  // BLOCK_LOG2. A lower setting takes effect at the next update.
  dc_t dc_r[RAILS];
  diff_t difference_r[RAILS];
  logic difference_valid_r;
  logic [GEAR_W-1:0] gear_r;
  logic [GEAR_W-1:0] step_gear_r;
  logic [DWELL_W-1:0] dwell_r;
  logic dwell_done;

  // The difference is zero outside its update, so it does not toggle with
  // the accumulator and needs no feedback mux.
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RAILS; r++) begin
      difference_r[r] <= block_valid_r ? (diff_t'(accumulator_r[r]) <<< SUM_SHIFT) - diff_t'(dc_r[r]) : '0;
    end
  end

  // The gear and the block target stay put from a block's end to its update,
  // so the step gear can load in every clock.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      difference_valid_r <= 1'b0;
      step_gear_r <= '0;
    end else begin
      difference_valid_r <= block_valid_r;
      step_gear_r <= (gear_r < block_target_r) ? gear_r : block_target_r;
    end
  end

  assign dwell_done = dwell_r == DWELL_W'((64'd1 << gear_r) - 64'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RAILS; r++) begin
        dc_r[r] <= '0;
      end
      gear_r  <= '0;
      dwell_r <= '0;
    end else if (difference_valid_r) begin
      for (int r = 0; r < RAILS; r++) begin
        dc_r[r] <= dc_r[r] + DC_W'(difference_r[r] >>> step_gear_r);
      end
      if (gear_r >= block_target_r) begin
        gear_r  <= block_target_r;
        dwell_r <= '0;
      end else if (dwell_done) begin
        gear_r  <= gear_r + 1'b1;
        dwell_r <= '0;
      end else begin
        dwell_r <= dwell_r + 1'b1;
      end
    end
  end

  // CORRECTION
  // Each sample is corrected with the estimate of its own clock in
  // in_adc_r. The estimate is split into its floor and its half bit, so the
  // rounded subtraction is one add with a carry in.
  rounded_t unclamped_r[RAILS];
  sample_t corrected[RAILS];
  logic delayed_valid_r;
  logic [LOG2_W-1:0] delayed_log2_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < RAILS; r++) begin
      unclamped_r[r] <= rounded_t'(sample_t'({in_adc_r[r], {ADC_SHIFT{1'b0}}}))
          - rounded_t'(sample_t'(dc_r[r][DC_W-1-:SAMPLE_W])) - rounded_t'({1'b0, dc_r[r][DC_FRAC-1]});
    end
    delayed_log2_r <= log2_r;
  end

  // OUTPUT
  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      if (unclamped_r[r] > SAMPLE_MAX) begin
        corrected[r] = SAMPLE_MAX[SAMPLE_W-1:0];
      end else if (unclamped_r[r] < SAMPLE_MIN) begin
        corrected[r] = SAMPLE_MIN[SAMPLE_W-1:0];
      end else begin
        corrected[r] = unclamped_r[r][SAMPLE_W-1:0];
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
    o_data.re <= corrected[0];
    o_data.im <= corrected[1];
  end

  // DC REPORT
  // o_dc must show the estimate that corrected the sample on o_data, which
  // is the one of two clocks earlier. An update changes dc_r at most once in
  // three clocks, so o_dc is loaded two clocks after each update instead of
  // through a second copy of the estimate.
  cplx_t dc_floor;
  logic  dc_updated_r;
  logic  dc_report_r;

  assign dc_floor.re = dc_r[0][DC_W-1-:SAMPLE_W];
  assign dc_floor.im = dc_r[1][DC_W-1-:SAMPLE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dc_updated_r <= 1'b0;
      dc_report_r <= 1'b0;
      o_dc <= '0;
    end else begin
      dc_updated_r <= difference_valid_r;
      dc_report_r  <= dc_updated_r;
      if (dc_report_r) begin
        o_dc <= dc_floor;
      end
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
    output_log2_r <= delayed_log2_r;
    square_r[0] <= SQUARE_W'(o_data.re * o_data.re);
    square_r[1] <= SQUARE_W'(o_data.im * o_data.im);
    square_log2_r <= output_log2_r;
    energy_r <= ENERGY_W'(square_r[0]) + ENERGY_W'(square_r[1]);
    energy_log2_r <= square_log2_r;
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
  // The window length is taken from the setting that came with its first
  // sample. The running sum restarts at every window start, so it needs no
  // enable while the count waits for the first energy. In the clock after a
  // window's end the sum and the length still hold that window's.
  logic [LOG2_MAX-1:0] count_r;
  logic [LOG2_W-1:0] window_log2_r;
  logic [SUM_W-1:0] sum_r;
  logic window_done_r;
  logic window_start;
  logic [LOG2_W-1:0] window_log2;
  logic [SUM_W-1:0] sum_nxt;
  logic window_end;
  logic [SUM_W-1:0] window_sum;

  assign window_start = count_r == '0;
  assign window_log2 = window_start ? energy_log2_r : window_log2_r;
  assign sum_nxt = (window_start ? '0 : sum_r) + SUM_W'(energy_r);
  assign window_end = count_r == LOG2_MAX'((64'd1 << window_log2) - 64'd1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      window_log2_r <= LOG2_W'(LOG2_MIN);
      sum_r <= '0;
      window_done_r <= 1'b0;
    end else begin
      window_done_r <= energy_valid_r && window_end;
      sum_r <= sum_nxt;
      if (energy_valid_r) begin
        window_log2_r <= window_log2;
        count_r <= window_end ? '0 : count_r + 1'b1;
      end
    end
  end

  // MEAN
  // The shifter sees zero outside a window end, because the sum changes in
  // every clock. The mean of values up to 2^31 never exceeds 32 bits, so no
  // clamp is needed.
  assign window_sum = window_done_r ? sum_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_power <= '0;
      o_power_ready <= 1'b0;
    end else begin
      o_power_ready <= window_done_r;
      if (window_done_r) begin
        o_power <= MEAN_W'(window_sum >> window_log2_r);
      end
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_gear_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gear_r <= GEAR_W'(GEAR_MAX));
  a_dwell_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (64'(dwell_r) >> gear_r) == 0);
  a_update_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_valid_r |=> !block_valid_r ##1 !block_valid_r);
  a_dc_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) |-> o_dc == $past(
      dc_floor, 2
  ));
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
      window_done_r |-> (sum_r >> window_log2_r) <= SUM_W'(64'd1 << 31));
`endif

endmodule
