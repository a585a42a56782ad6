// Reciprocal of the symbol increment by table seed and two Newton steps.
module sd_mf_recip
  import sd_pkg::*;
  import sd_mf_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  lane_ch_t                 i_ch,
    input  logic     [SYM_INC_W-1:0] i_sym_inc,
    input  logic     [    BIN_W-1:0] i_bin,
    output logic                     o_valid,
    output lane_ch_t                 o_ch,
    output recip_t                   o_recip
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned SEED_SHIFT = RECIP_FRAC - sd_mf_coeffs_pkg::RECIP_FRAC;
  localparam int unsigned WIDE_W = RECIP_W + 3;
  localparam int unsigned PROD_W = SYM_INC_W + RECIP_W + 2;
  localparam int unsigned NEWTON_W = RECIP_W + WIDE_W + 1;
  localparam logic signed [WIDE_W-1:0] TWO = WIDE_W'(2) <<< RECIP_FRAC;
  localparam logic signed [WIDE_W-1:0] RECIP_MAX = WIDE_W'((1 <<< RECIP_W) - 1);

  typedef logic signed [WIDE_W-1:0] wide_t;

  logic [STAGES-1:0] valid_r;
  lane_ch_t ch_r[STAGES];
  logic [SYM_INC_W-1:0] x_r[4];
  recip_t r_r[6];
  wide_t t_r[2];
  wide_t e_r[2];
  wide_t r1_full;
  wide_t r2_full;

  // ---------------------------------------------------------------------------
  // SEED
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_r[0]  <= i_sym_inc;
      r_r[0]  <= RECIP_W'(sd_mf_coeffs_pkg::RECIP_SEED[i_bin]) << SEED_SHIFT;
      ch_r[0] <= i_ch;
    end
  end

  // ---------------------------------------------------------------------------
  // NEWTON STEPS
  // ---------------------------------------------------------------------------
  // r <- r (2 - x r), each product and difference in its own stage
  assign r1_full = WIDE_W'((NEWTON_W'({1'b0, r_r[2]}) * NEWTON_W'(e_r[0])) >> RECIP_FRAC);
  assign r2_full = WIDE_W'((NEWTON_W'({1'b0, r_r[5]}) * NEWTON_W'(e_r[1])) >> RECIP_FRAC);

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      t_r[0]  <= WIDE_W'((PROD_W'(x_r[0]) * PROD_W'(r_r[0])) >> SYM_INC_W);
      x_r[1]  <= x_r[0];
      r_r[1]  <= r_r[0];
      ch_r[1] <= ch_r[0];
    end
    if (valid_r[1]) begin
      e_r[0]  <= (t_r[0] > TWO) ? '0 : TWO - t_r[0];
      x_r[2]  <= x_r[1];
      r_r[2]  <= r_r[1];
      ch_r[2] <= ch_r[1];
    end
    if (valid_r[2]) begin
      r_r[3]  <= (r1_full > RECIP_MAX) ? RECIP_MAX[RECIP_W-1:0] : RECIP_W'(r1_full);
      x_r[3]  <= x_r[2];
      ch_r[3] <= ch_r[2];
    end
    if (valid_r[3]) begin
      t_r[1]  <= WIDE_W'((PROD_W'(x_r[3]) * PROD_W'(r_r[3])) >> SYM_INC_W);
      r_r[4]  <= r_r[3];
      ch_r[4] <= ch_r[3];
    end
    if (valid_r[4]) begin
      e_r[1]  <= (t_r[1] > TWO) ? '0 : TWO - t_r[1];
      r_r[5]  <= r_r[4];
      ch_r[5] <= ch_r[4];
    end
    if (valid_r[5]) begin
      o_recip <= (r2_full > RECIP_MAX) ? RECIP_MAX[RECIP_W-1:0] : RECIP_W'(r2_full);
      ch_r[6] <= ch_r[5];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_valid};
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_ch = ch_r[STAGES-1];

endmodule
