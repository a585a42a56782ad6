// Polyphase channelizer: 16 channels of 8 Msps, two per clock.
module sd_chan
  import sd_pkg::*;
  import sd_chan_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  cplx_t                      i_data,
    output chan_item_t [NUM_LANES-1:0] o_lane
);

  localparam int unsigned STAGES = FFT_STAGES;
  localparam int unsigned OUT_SHIFT = BRANCH_FRAC;
  localparam int unsigned ROUNDED_W = FFT_OUT_W - OUT_SHIFT + 1;
  localparam logic signed [FFT_OUT_W:0] ROUND = (FFT_OUT_W + 1)'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MAX = ROUNDED_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] SAMPLE_MIN = -ROUNDED_W'(1 << (SAMPLE_W - 1));

  // POLYPHASE FILTER
  logic tap_valid;
  tag_t tap_tag;
  cplx_t [CHAIN_TAPS-1:0] tap_data;
  coef_t [CHAIN_TAPS-1:0] tap_coef;
  logic [VALID_COPIES-1:0] branch_valid;
  tag_t branch_tag;
  branch_t branch_low;
  branch_t branch_high;

  sd_chan_poly u_poly (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_data (i_data),
      .o_valid(tap_valid),
      .o_tag  (tap_tag),
      .o_data (tap_data),
      .o_coef (tap_coef)
  );

  sd_chan_mac u_mac (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tap_valid),
      .i_tag  (tap_tag),
      .i_data (tap_data),
      .i_coef (tap_coef),
      .o_valid(branch_valid),
      .o_tag  (branch_tag),
      .o_low  (branch_low),
      .o_high (branch_high)
  );

  // SIZE CHECK
  // A 4-point FFT would need the swap and the -j rotation in one butterfly.
  if (DECIMATION < 4 || DECIMATION != (1 << PHASE_W)) begin : g_size_check
    $error("sd_chan: the lane size must be a power of two from 4");
  end

  // FFT
  // Stage s pairs items DECIMATION / 2^s apart. All but the last two stages
  // need a multiplier, the one before last rotates by -j and the last by nothing.
  logic [VALID_COPIES-1:0] stage_valid[STAGES+1];
  tag_t stage_tag[STAGES+1];
  logic signed [FFT_OUT_W-1:0] stage_upper_re[STAGES+1];
  logic signed [FFT_OUT_W-1:0] stage_upper_im[STAGES+1];
  logic signed [FFT_OUT_W-1:0] stage_lower_re[STAGES+1];
  logic signed [FFT_OUT_W-1:0] stage_lower_im[STAGES+1];

  assign stage_valid[0] = branch_valid;
  assign stage_tag[0] = branch_tag;
  assign stage_upper_re[0] = FFT_OUT_W'(branch_low.re);
  assign stage_upper_im[0] = FFT_OUT_W'(branch_low.im);
  assign stage_lower_re[0] = FFT_OUT_W'(branch_high.re);
  assign stage_lower_im[0] = FFT_OUT_W'(branch_high.im);

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned IN_W = BRANCH_W + s;
    localparam int unsigned DELAY = (s == 0) ? 0 : (DECIMATION >> s);
    localparam twiddle_e TWIDDLE = (s + 2 < STAGES) ? TWIDDLE_TABLE
        : (s + 2 == STAGES) ? TWIDDLE_MINUS_J : TWIDDLE_NONE;

    logic signed [IN_W:0] upper_re;
    logic signed [IN_W:0] upper_im;
    logic signed [IN_W:0] lower_re;
    logic signed [IN_W:0] lower_im;

    sd_chan_fft_stage #(
        .IN_W    (IN_W),
        .DELAY   (DELAY),
        .TWIDDLE (TWIDDLE),
        .STEP    (TWIDDLE_STRIDE << s),
        .USE_SWAP(s == 0)
    ) u_stage (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (stage_valid[s]),
        .i_tag     (stage_tag[s]),
        .i_upper_re(stage_upper_re[s][IN_W-1:0]),
        .i_upper_im(stage_upper_im[s][IN_W-1:0]),
        .i_lower_re(stage_lower_re[s][IN_W-1:0]),
        .i_lower_im(stage_lower_im[s][IN_W-1:0]),
        .o_valid   (stage_valid[s+1]),
        .o_tag     (stage_tag[s+1]),
        .o_upper_re(upper_re),
        .o_upper_im(upper_im),
        .o_lower_re(lower_re),
        .o_lower_im(lower_im)
    );

    if (IN_W + 1 < FFT_OUT_W) begin : g_extend
      assign stage_upper_re[s+1] = FFT_OUT_W'(upper_re);
      assign stage_upper_im[s+1] = FFT_OUT_W'(upper_im);
      assign stage_lower_re[s+1] = FFT_OUT_W'(lower_re);
      assign stage_lower_im[s+1] = FFT_OUT_W'(lower_im);
    end else begin : g_last
      assign stage_upper_re[s+1] = upper_re;
      assign stage_upper_im[s+1] = upper_im;
      assign stage_lower_re[s+1] = lower_re;
      assign stage_lower_im[s+1] = lower_im;
    end
  end

  // OUTPUT ROUNDING
  function automatic sample_t round_saturate(input logic signed [FFT_OUT_W-1:0] value);
    logic signed [  FFT_OUT_W:0] biased;
    logic signed [ROUNDED_W-1:0] rounded;
    biased  = (FFT_OUT_W + 1)'(value) + ROUND;
    rounded = ROUNDED_W'(biased >>> OUT_SHIFT);
    if (rounded > SAMPLE_MAX) return SAMPLE_MAX[SAMPLE_W-1:0];
    if (rounded < SAMPLE_MIN) return SAMPLE_MIN[SAMPLE_W-1:0];
    return rounded[SAMPLE_W-1:0];
  endfunction

  // LANE OUTPUTS
  // Pairs leave the FFT in bit-reversed order, channel k on the upper output
  // and channel k + 8 on the lower. Channel 8 (Nyquist) is dropped.
  logic fft_valid;
  logic [LANE_CH_W-1:0] fft_channel;

  assign fft_valid   = stage_valid[STAGES][0] && stage_tag[STAGES].ok;
  assign fft_channel = {<<{stage_tag[STAGES].phase}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lane[0].valid <= 1'b0;
      o_lane[1].valid <= 1'b0;
    end else begin
      o_lane[0].valid <= fft_valid;
      o_lane[1].valid <= fft_valid && fft_channel != '0;
    end
  end

  // Channel and data load every clock, so they change while valid is low.
  always_ff @(posedge i_clk) begin
    o_lane[0].channel <= fft_channel;
    o_lane[0].data.re <= round_saturate(stage_upper_re[STAGES]);
    o_lane[0].data.im <= round_saturate(stage_upper_im[STAGES]);
    o_lane[1].channel <= fft_channel;
    o_lane[1].data.re <= round_saturate(stage_lower_re[STAGES]);
    o_lane[1].data.im <= round_saturate(stage_lower_im[STAGES]);
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  localparam int unsigned RUN_W = 6;
  localparam int unsigned STEADY_RUN = 2 * DECIMATION + 1;  // inputs behind an output and the next

  logic [RUN_W-1:0] input_run_r;
  logic [LANE_CH_W-1:0] last_channel_r;
  logic seen_r;

  function automatic logic [LANE_CH_W-1:0] next_channel(input logic [LANE_CH_W-1:0] channel);
    logic [LANE_CH_W-1:0] slot;
    slot = {<<{channel}};
    slot = slot + 1'b1;
    return {<<{slot}};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_run_r <= '0;
      seen_r <= 1'b0;
      last_channel_r <= '0;
    end else begin
      if (!i_valid) begin
        input_run_r <= '0;
      end else if (input_run_r != '1) begin
        input_run_r <= input_run_r + 1'b1;
      end
      if (o_lane[0].valid) begin
        seen_r <= 1'b1;
        last_channel_r <= o_lane[0].channel;
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_cadence
    a_cadence :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_lane[lane].valid && input_run_r >= RUN_W'(STEADY_RUN) |-> ##DECIMATION
        o_lane[lane].valid && o_lane[lane].channel == $past(
        o_lane[lane].channel, DECIMATION
    ));
    a_reset_quiet :
    assert property (@(posedge i_clk) !i_rst_n |=> !o_lane[lane].valid);
  end

  a_every_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lane[0].valid && input_run_r >= RUN_W'(STEADY_RUN) |=> o_lane[0].valid);
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lane[0].valid && seen_r |-> o_lane[0].channel == next_channel(
      last_channel_r
  ));
  a_lane_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lane[1].valid |-> o_lane[0].valid && o_lane[1].channel == o_lane[0].channel);
  a_nyquist_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lane[0].valid |-> o_lane[1].valid == (o_lane[0].channel != '0));
`endif

endmodule
