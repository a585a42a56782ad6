// Running window power of every carrier and phase over each UW length.
module sd_det_power
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_s2_valid,
    input  det_cplx_t                 i_s2_sample,
    input  det_cplx_t [  LENGTHS-1:0] i_s2_leaving,
    input  logic                      i_s3_valid,
    input  logic                      i_s3_compute,
    input  logic      [LANE_CH_W-1:0] i_s3_channel,
    input  logic                      i_s3_mid,
    input  logic                      i_s3_cold,
    input  uw_len_t                   i_s3_length,
    output logic      [  POWER_W-1:0] o_s4_power     // sum over the item's UW length
);

  localparam int unsigned DELTA_W = MAG_W + 1;

  logic signed [DELTA_W-1:0] delta_s3[LENGTHS];
  logic [POWER_W-1:0] power_r[LANE_CHANNELS][PHASES][LENGTHS];
  logic [POWER_W-1:0] power_nxt[LENGTHS];
  logic [1:0] slot_s3;

  function automatic logic [SQUARE_W-1:0] square(input det_sample_t value);
    logic signed [SQUARE_W:0] wide;
    wide = (SQUARE_W + 1)'(value);
    return SQUARE_W'(wide * wide);
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(input det_cplx_t value);
    return MAG_W'(square(value.re)) + MAG_W'(square(value.im));
  endfunction

  // CHANGES
  // Squares of the short detector word are small, so both magnitudes and their
  // difference fit one stage.
  always_ff @(posedge i_clk) begin
    if (i_s2_valid) begin
      for (int l = 0; l < LENGTHS; l++) begin
        delta_s3[l] <= $signed({1'b0, magnitude(i_s2_sample)}) -
            $signed({1'b0, magnitude(i_s2_leaving[l])});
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
      power_nxt[l] = base + POWER_W'(delta_s3[l]);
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
  assign slot_s3 = length_slot(held_length(i_s3_length));

  always_ff @(posedge i_clk) begin
    if (i_s3_valid && i_s3_compute) begin
      for (int l = 0; l < LENGTHS; l++) begin
        if (slot_s3 == 2'(l)) begin
          o_s4_power <= power_nxt[l];
        end
      end
    end
  end

endmodule
