// Per-carrier block-floating scale that reduces samples to the detector word.
module sd_det_scale
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,    // accepted item, one clock after the lane input
    input  logic      [LANE_CH_W-1:0] i_channel,
    input  logic                      i_cold,
    input  cplx_t                     i_data,
    output det_cplx_t                 o_sample    // same clock as i_valid
);

  logic [ITEM_COUNT_W-1:0] count_r[LANE_CHANNELS];
  logic [SCALE_W-1:0] scale_r[LANE_CHANNELS];
  logic [LEVEL_W-1:0] level_r[LANE_CHANNELS];
  logic [ITEM_COUNT_W-1:0] index;

  logic measure_valid_r;
  logic [LANE_CH_W-1:0] measure_channel_r;
  logic [ITEM_COUNT_W-1:0] measure_index_r;
  logic [SAMPLE_W+1:0] measure_level_r;  // |re| + |im| of one item

  function automatic det_sample_t reduce(input sample_t value, input logic [SCALE_W-1:0] shift);
    logic signed [SAMPLE_W:0] shifted;
    logic signed [SAMPLE_W:0] rounded;
    shifted = $signed({value, 1'b0}) >>> shift;
    rounded = (shifted + (SAMPLE_W + 1)'(1)) >>> 1;
    if (rounded > (SAMPLE_W + 1)'(DET_SAMPLE_MAX)) return det_sample_t'(DET_SAMPLE_MAX);
    if (rounded < -(SAMPLE_W + 1)'(DET_SAMPLE_MAX)) return -det_sample_t'(DET_SAMPLE_MAX);
    return rounded[DET_SAMPLE_W-1:0];
  endfunction

  function automatic logic [SAMPLE_W:0] magnitude(input sample_t value);
    return value[SAMPLE_W-1] ? -(SAMPLE_W + 1)'(value) : (SAMPLE_W + 1)'(value);
  endfunction

  // The leading one of the level sets the shift.
  function automatic logic [SCALE_W-1:0] scale_of(input logic [LEVEL_W-1:0] level);
    int msb;
    msb = 0;
    for (int b = 0; b < LEVEL_W; b++) begin
      if (level[b]) msb = b;
    end
    return (msb > SCALE_OFFSET) ? SCALE_W'(msb - SCALE_OFFSET) : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // ITEMS SINCE THE COLD OPENING
  // ---------------------------------------------------------------------------
  assign index = i_cold ? '0 : count_r[i_channel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        count_r[c] <= '0;
      end
    end else if (i_valid) begin
      count_r[i_channel] <= (index == ITEM_COUNT_W'(SCALE_READY)) ? index : index + 1'b1;
    end
  end

  // REDUCTION
  // Items before the scale is known enter as zero. They lie before the oldest
  // sample of the first armed window.
  always_comb begin
    if (index == ITEM_COUNT_W'(SCALE_READY)) begin
      o_sample.re = reduce(i_data.re, scale_r[i_channel]);
      o_sample.im = reduce(i_data.im, scale_r[i_channel]);
    end else begin
      o_sample = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // LEVEL MEASUREMENT
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      measure_valid_r <= 1'b0;
    end else begin
      measure_valid_r <= i_valid;
    end
    if (i_valid) begin
      measure_channel_r <= i_channel;
      measure_index_r <= index;
      measure_level_r <= (SAMPLE_W + 2)'(magnitude(
          i_data.re
      )) + (SAMPLE_W + 2)'(magnitude(
          i_data.im
      ));
    end
  end

  // The scale is set one item before it is needed, so the level of the last
  // measured item has settled even when the carrier's items are back to back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        scale_r[c] <= '0;
      end
    end else if (measure_valid_r && measure_index_r == ITEM_COUNT_W'(SCALE_FIRST + SCALE_ITEMS)) begin
      scale_r[measure_channel_r] <= scale_of(level_r[measure_channel_r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        level_r[c] <= '0;
      end
    end else if (measure_valid_r && measure_index_r == ITEM_COUNT_W'(SCALE_FIRST)) begin
      level_r[measure_channel_r] <= LEVEL_W'(measure_level_r);
    end else if (measure_valid_r && measure_index_r > ITEM_COUNT_W'(SCALE_FIRST) &&
                 measure_index_r < ITEM_COUNT_W'(SCALE_FIRST + SCALE_ITEMS)) begin
      level_r[measure_channel_r] <= level_r[measure_channel_r] + LEVEL_W'(measure_level_r);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_after_scale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      measure_valid_r && measure_index_r == ITEM_COUNT_W'(SCALE_FIRST + SCALE_ITEMS) |->
      !(i_valid && i_channel == measure_channel_r && index == ITEM_COUNT_W'(SCALE_READY)));
  a_sample_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> o_sample.re != det_sample_t'(-DET_SAMPLE_MAX - 1) &&
      o_sample.im != det_sample_t'(-DET_SAMPLE_MAX - 1));
`endif

endmodule
