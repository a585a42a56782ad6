// One rail of the cubic Lagrange interpolator in Farrow form.
module sd_mf_farrow
  import sd_pkg::*;
  import sd_mf_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  mf_sample_t [FARROW_TAPS-1:0] i_taps,   // newest first
    input  frac_t                        i_frac,
    output logic                         o_valid,
    output sample_t                      o_sample
);

  // Work in units of 2^-4 output LSB. Taps arrive with 2 fraction bits.
  localparam int unsigned WORK_FRAC = 4;
  localparam int unsigned SUM_W = MF_W + 5;
  localparam int unsigned V_W = 24;
  localparam int unsigned SIXTH_PROD_W = SUM_W + 19;
  localparam int unsigned MU_PROD_W = V_W + FRAC_W + 1;
  localparam int unsigned SIXTH_FRAC = 18;
  localparam logic signed [18:0] SIXTH = 19'sd43691;  // round(2^18 / 6)
  localparam int unsigned SIXTH_DROP = SIXTH_FRAC + MF_FRAC - WORK_FRAC;
  localparam int unsigned HALF_SHIFT = WORK_FRAC - MF_FRAC - 1;
  localparam logic signed [V_W-1:0] ROUND = V_W'(1) <<< (WORK_FRAC - 1);
  localparam logic signed [V_W-1:0] OUT_MAX = V_W'((1 <<< (SAMPLE_W - 1)) - 1);
  localparam logic signed [V_W-1:0] OUT_MIN = -(V_W'(1) <<< (SAMPLE_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [V_W-1:0] v_t;

  logic [FARROW_LATENCY-1:0] valid_r;
  frac_t frac_r[6];
  sum_t s3_r;
  sum_t s2_r;
  sum_t s1_r;
  sum_t s0_r;
  v_t v3_r;
  v_t v2_r[2];
  v_t v1_r[4];
  v_t v0_r[6];
  v_t acc_r[5];
  v_t final_sum;
  logic signed [FRAC_W:0] mu[3];

  // ---------------------------------------------------------------------------
  // POLYNOMIAL COEFFICIENTS
  // ---------------------------------------------------------------------------
  // 6 v3, 2 v2, 6 v1 and v0 of the Lagrange cubic on nodes -1, 0, 1, 2
  sum_t z[FARROW_TAPS];
  sum_t inner;

  always_comb begin
    for (int k = 0; k < FARROW_TAPS; k++) begin
      z[k] = SUM_W'(i_taps[k]);
    end
    inner = z[1] - z[2];
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s3_r <= (inner <<< 1) + inner + z[3] - z[0];
      s2_r <= z[0] + z[2] - (z[1] <<< 1);
      s1_r <= (z[2] <<< 2) + (z[2] <<< 1) - (z[1] <<< 1) - z[1] - (z[0] <<< 1) - z[3];
      s0_r <= z[1];
      frac_r[0] <= i_frac;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      v3_r <= V_W'((SIXTH_PROD_W'(s3_r) * SIXTH_PROD_W'(SIXTH)) >>> SIXTH_DROP);
      v2_r[0] <= V_W'(s2_r) <<< HALF_SHIFT;
      v1_r[0] <= V_W'((SIXTH_PROD_W'(s1_r) * SIXTH_PROD_W'(SIXTH)) >>> SIXTH_DROP);
      v0_r[0] <= (V_W'(s0_r) <<< (WORK_FRAC - MF_FRAC)) + ROUND;
      frac_r[1] <= frac_r[0];
    end
  end

  // ---------------------------------------------------------------------------
  // HORNER STEPS
  // ---------------------------------------------------------------------------
  assign mu[0] = {1'b0, frac_r[1]};
  assign mu[1] = {1'b0, frac_r[3]};
  assign mu[2] = {1'b0, frac_r[5]};

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      acc_r[0]  <= V_W'((MU_PROD_W'(v3_r) * MU_PROD_W'(mu[0])) >>> FRAC_W);
      v2_r[1]   <= v2_r[0];
      v1_r[1]   <= v1_r[0];
      v0_r[1]   <= v0_r[0];
      frac_r[2] <= frac_r[1];
    end
    if (valid_r[2]) begin
      acc_r[1]  <= acc_r[0] + v2_r[1];
      v1_r[2]   <= v1_r[1];
      v0_r[2]   <= v0_r[1];
      frac_r[3] <= frac_r[2];
    end
    if (valid_r[3]) begin
      acc_r[2]  <= V_W'((MU_PROD_W'(acc_r[1]) * MU_PROD_W'(mu[1])) >>> FRAC_W);
      v1_r[3]   <= v1_r[2];
      v0_r[3]   <= v0_r[2];
      frac_r[4] <= frac_r[3];
    end
    if (valid_r[4]) begin
      acc_r[3]  <= acc_r[2] + v1_r[3];
      v0_r[4]   <= v0_r[3];
      frac_r[5] <= frac_r[4];
    end
    if (valid_r[5]) begin
      acc_r[4] <= V_W'((MU_PROD_W'(acc_r[3]) * MU_PROD_W'(mu[2])) >>> FRAC_W);
      v0_r[5]  <= v0_r[4];
    end
  end

  // ---------------------------------------------------------------------------
  // ROUND AND SATURATE
  // ---------------------------------------------------------------------------
  assign final_sum = (acc_r[4] + v0_r[5]) >>> WORK_FRAC;

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      if (final_sum > OUT_MAX) o_sample <= OUT_MAX[SAMPLE_W-1:0];
      else if (final_sum < OUT_MIN) o_sample <= OUT_MIN[SAMPLE_W-1:0];
      else o_sample <= SAMPLE_W'(final_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[FARROW_LATENCY-2:0], i_valid};
  end

  assign o_valid = valid_r[FARROW_LATENCY-1];

endmodule
