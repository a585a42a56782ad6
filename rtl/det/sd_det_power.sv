// Running window power of every carrier and phase over 32, 48 and 64 samples.
module sd_det_power
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_s1_valid,
    input  cplx_t                   i_s1_sample,
    input  cplx_t   [  LENGTHS-1:0] i_s1_leaving,
    input  logic                    i_s2_valid,
    input  logic                    i_s3_valid,
    input  logic                    i_s3_compute,
    input  logic    [LANE_CH_W-1:0] i_s3_channel,
    input  logic                    i_s3_mid,
    input  logic                    i_s3_cold,
    input  uw_len_t                 i_s3_length,
    output logic    [  POWER_W-1:0] o_s4_power     // sum over the item's UW length
);

  localparam int unsigned TERMS = LENGTHS + 1;  // newest sample, then the leaving ones

  logic [SQUARE_W-2:0] square_re_s2[TERMS];
  logic [SQUARE_W-2:0] square_im_s2[TERMS];
  logic [SQUARE_W-1:0] mag_s3[TERMS];
  logic [POWER_W-1:0] power_r[LANE_CHANNELS][PHASES][LENGTHS];
  logic [POWER_W-1:0] power_nxt[LENGTHS];

  function automatic logic [SQUARE_W-2:0] square(input logic signed [SQUARE_W-1:0] value);
    return (SQUARE_W - 1)'(value * value);
  endfunction

  // SQUARES
  always_ff @(posedge i_clk) begin
    if (i_s1_valid) begin
      for (int t = 0; t < TERMS; t++) begin
        logic signed [SQUARE_W-1:0] re;
        logic signed [SQUARE_W-1:0] im;
        re = SQUARE_W'((t == 0) ? i_s1_sample.re : i_s1_leaving[t-1].re);
        im = SQUARE_W'((t == 0) ? i_s1_sample.im : i_s1_leaving[t-1].im);
        square_re_s2[t] <= square(re);
        square_im_s2[t] <= square(im);
      end
    end
  end

  // MAGNITUDES
  always_ff @(posedge i_clk) begin
    if (i_s2_valid) begin
      for (int t = 0; t < TERMS; t++) begin
        mag_s3[t] <= SQUARE_W'(square_re_s2[t]) + SQUARE_W'(square_im_s2[t]);
      end
    end
  end

  // ACCUMULATE
  // The sums are exact, so adding the newest and removing the leaving sample
  // never drifts. A cold opening restarts both phases from zero.
  always_comb begin
    for (int l = 0; l < LENGTHS; l++) begin
      logic [POWER_W-1:0] base;
      base = i_s3_cold ? '0 : power_r[i_s3_channel][i_s3_mid][l];
      power_nxt[l] = base + POWER_W'(mag_s3[0]) - POWER_W'(mag_s3[l+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_s3_valid) begin
      for (int p = 0; p < PHASES; p++) begin
        if (i_s3_mid == p[0]) begin
          power_r[i_s3_channel][p] <= power_nxt;
        end else if (i_s3_cold) begin
          for (int l = 0; l < LENGTHS; l++) begin
            power_r[i_s3_channel][p][l] <= '0;
          end
        end
      end
    end
  end

  // STAGE 4
  always_ff @(posedge i_clk) begin
    if (i_s3_valid && i_s3_compute) begin
      o_s4_power <= power_nxt[length_slot(i_s3_length)];
    end
  end

endmodule
