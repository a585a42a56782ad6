// One rail of the folded matched filter with a delay line per carrier.
module sd_mf_fir
  import sd_pkg::*;
  import sd_mf_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_valid,
    input  lane_ch_t                   i_ch,
    input  sample_t                    i_sample,
    input  logic                       i_flush,
    input  coef_t      [HALF_TAPS-1:0] i_coef,    // valid one clock after i_valid
    output mf_sample_t                 o_sample
);

  localparam int unsigned PRE_W = SAMPLE_W + 1;
  localparam int unsigned FULL_W = PRE_W + COEF_W;
  localparam int unsigned PROD_W = 26;
  localparam int unsigned ACC_W = 30;
  localparam int unsigned PROD_DROP = sd_mf_coeffs_pkg::COEF_FRAC - 8;
  localparam int unsigned OUT_DROP = 8 - MF_FRAC;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) <<< (OUT_DROP - 1);
  localparam logic signed [ACC_W-1:0] OUT_MAX = ACC_W'((1 <<< (MF_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] OUT_MIN = -(ACC_W'(1) <<< (MF_W - 1));
  localparam int unsigned SUMS1 = (HALF_TAPS + 1) / 2;
  localparam int unsigned SUMS2 = (SUMS1 + 1) / 2;
  localparam int unsigned SUMS3 = (SUMS2 + 1) / 2;  // the last level adds three at most

  typedef logic signed [PRE_W-1:0] pre_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  // ---------------------------------------------------------------------------
  // DELAY LINES
  // ---------------------------------------------------------------------------
  // A cold opening flushes the line, so the first outputs see zeros ahead of
  // the opening sample instead of the carrier's previous burst.
  sample_t line_r[LANE_CHANNELS][LINE_DEPTH];
  sample_t tap[TAPS];

  always_comb begin
    tap[0] = i_sample;
    for (int k = 1; k < TAPS; k++) begin
      tap[k] = i_flush ? '0 : line_r[i_ch][k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < LINE_DEPTH; k++) begin
        line_r[i_ch][k] <= tap[k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FOLD AND MULTIPLY
  // ---------------------------------------------------------------------------
  pre_t  pre_r [HALF_TAPS];
  prod_t prod_r[HALF_TAPS];

  // The fold keeps its enable, because the taps change again once the line
  // has shifted and it would otherwise load twice per sample.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int k = 0; k < HALF_TAPS - 1; k++) begin
        pre_r[k] <= PRE_W'(tap[k]) + PRE_W'(tap[TAPS-1-k]);
      end
      pre_r[HALF_TAPS-1] <= PRE_W'(tap[HALF_TAPS-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HALF_TAPS; k++) begin
      prod_r[k] <= PROD_W'((FULL_W'(pre_r[k]) * FULL_W'(i_coef[k])) >>> PROD_DROP);
    end
  end

  // ---------------------------------------------------------------------------
  // ADDER TREE
  // ---------------------------------------------------------------------------
  // Each level is padded with zeros to an even count, and the last one to
  // three, so that an odd member passes through.
  acc_t level1[2*SUMS1];
  acc_t level2[2*SUMS2];
  acc_t level3[2*SUMS3];
  acc_t level4[3];
  acc_t sum1_r[SUMS1];
  acc_t sum2_r[SUMS2];
  acc_t sum3_r[SUMS3];
  acc_t sum4_r[2];
  acc_t total;

  for (genvar k = 0; k < 2 * SUMS1; k++) begin : g_level1
    if (k < HALF_TAPS) begin : g_tap
      assign level1[k] = ACC_W'(prod_r[k]);
    end else begin : g_pad
      assign level1[k] = '0;
    end
  end

  for (genvar k = 0; k < 2 * SUMS2; k++) begin : g_level2
    if (k < SUMS1) begin : g_sum
      assign level2[k] = sum1_r[k];
    end else begin : g_pad
      assign level2[k] = '0;
    end
  end

  for (genvar k = 0; k < 2 * SUMS3; k++) begin : g_level3
    if (k < SUMS2) begin : g_sum
      assign level3[k] = sum2_r[k];
    end else begin : g_pad
      assign level3[k] = '0;
    end
  end

  for (genvar k = 0; k < 3; k++) begin : g_level4
    if (k < SUMS3) begin : g_sum
      assign level4[k] = sum3_r[k];
    end else begin : g_pad
      assign level4[k] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < SUMS1; j++) sum1_r[j] <= level1[2*j] + level1[2*j+1];
    for (int j = 0; j < SUMS2; j++) sum2_r[j] <= level2[2*j] + level2[2*j+1];
    for (int j = 0; j < SUMS3; j++) sum3_r[j] <= level3[2*j] + level3[2*j+1];
    sum4_r[0] <= level4[0] + level4[1];
    sum4_r[1] <= level4[2] + ROUND;
  end

  // ---------------------------------------------------------------------------
  // ROUND AND SATURATE
  // ---------------------------------------------------------------------------
  assign total = (sum4_r[0] + sum4_r[1]) >>> OUT_DROP;

  always_ff @(posedge i_clk) begin
    if (total > OUT_MAX) o_sample <= OUT_MAX[MF_W-1:0];
    else if (total < OUT_MIN) o_sample <= OUT_MIN[MF_W-1:0];
    else o_sample <= MF_W'(total);
  end

endmodule
