// Four-tap cubic (Catmull-Rom) interpolator on half-symbol-spaced samples.
module sd_est_interp
  import sd_pkg::*;
  import sd_est_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic              i_bypass,  // pass x1 straight
    input  logic              i_seam,    // seam set, the point lies between x0 and x1
    input  cplx_t [      3:0] i_x,       // x0 .. x3, the point lies between x1 and x2
    input  logic  [ MU_W-1:0] i_mu,
    input  logic  [TAG_W-1:0] i_tag,
    output logic              o_valid,
    output cplx_t             o_y,
    output logic  [TAG_W-1:0] o_tag
);

  localparam int unsigned COEF_W = SAMPLE_W + 5;
  localparam int unsigned PROD_W = COEF_W + MU_W + 1;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned SEAM_W = COEF_W + 3;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [SEAM_W-1:0] seam_t;

  logic [DEPTH-1:0] valid_r;
  logic [TAG_W-1:0] tag_r[DEPTH];
  logic bypass_r[DEPTH];
  logic [MU_W-1:0] mu_r[DEPTH];

  // Coefficients are kept at twice their value to stay integer.
  coef_t c3_r[2];
  coef_t c2_r[2][2];
  coef_t c1_r[2][4];
  coef_t c0_r[2][6];
  logic signed [PROD_W-1:0] prod1_r[2];
  logic signed [PROD_W-1:0] prod3_r[2];
  logic signed [PROD_W-1:0] prod5_r[2];
  coef_t acc2_r[2];
  coef_t acc4_r[2];
  coef_t acc6_r[2];
  cplx_t y_r;

  function automatic coef_t ext(input sample_t value);
    return COEF_W'(value);
  endfunction

  function automatic seam_t wide(input sample_t value);
    return SEAM_W'(value);
  endfunction

  // eighths, rounded
  function automatic coef_t eighths(input seam_t sum);
    return COEF_W'((sum + seam_t'(4)) >>> 3);
  endfunction

  function automatic sample_t round_sat(input coef_t twice);
    coef_t value;
    value = (twice + coef_t'(1)) >>> 1;
    if (value > coef_t'(32767)) return sample_t'(32767);
    if (value < coef_t'(-32768)) return sample_t'(-32768);
    return value[SAMPLE_W-1:0];
  endfunction

  function automatic coef_t scale(input logic signed [PROD_W-1:0] product);
    return COEF_W'((product + PROD_W'(16384)) >>> 15);
  endfunction

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[DEPTH-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      tag_r[0] <= i_tag;
      bypass_r[0] <= i_bypass;
      mu_r[0] <= i_mu;
    end
    for (int s = 1; s < DEPTH; s++) begin
      if (valid_r[s-1]) begin
        tag_r[s] <= tag_r[s-1];
        bypass_r[s] <= bypass_r[s-1];
        mu_r[s] <= mu_r[s-1];
      end
    end
  end

  // DATAPATH PER RAIL
  for (genvar r = 0; r < 2; r++) begin : g_rail
    sample_t x0, x1, x2, x3;
    assign x0 = (r == 0) ? i_x[0].re : i_x[0].im;
    assign x1 = (r == 0) ? i_x[1].re : i_x[1].im;
    assign x2 = (r == 0) ? i_x[2].re : i_x[2].im;
    assign x3 = (r == 0) ? i_x[3].re : i_x[3].im;

    always_ff @(posedge i_clk) begin
      // polynomial, seam weights from gen_est_seam.py
      if (i_valid && i_seam) begin
        c3_r[r] <= eighths(11 * wide(x1) - 10 * wide(x0) - wide(x2));
        c2_r[r][0] <= eighths(24 * wide(x0) - 32 * wide(x1) + 11 * wide(x2) - 3 * wide(x3));
        c1_r[r][0] <= eighths(42 * wide(x1) - 25 * (wide(x0) + wide(x2)) + 8 * wide(x3));
        c0_r[r][0] <= 2 * ext(x0);
      end else if (i_valid) begin
        c3_r[r] <= ext(x3) - ext(x0) + 3 * (ext(x1) - ext(x2));
        c2_r[r][0] <= 2 * ext(x0) - 5 * ext(x1) + 4 * ext(x2) - ext(x3);
        c1_r[r][0] <= ext(x2) - ext(x0);
        c0_r[r][0] <= 2 * ext(x1);
      end
      for (int s = 1; s < 6; s++) begin
        if (valid_r[s-1]) begin
          c0_r[r][s] <= c0_r[r][s-1];
          if (s < 4) c1_r[r][s] <= c1_r[r][s-1];
          if (s < 2) c2_r[r][s] <= c2_r[r][s-1];
        end
      end

      // Horner steps, one multiply or one add per stage
      if (valid_r[0]) prod1_r[r] <= c3_r[r] * signed'({1'b0, mu_r[0]});
      if (valid_r[1]) acc2_r[r] <= scale(prod1_r[r]) + c2_r[r][1];
      if (valid_r[2]) prod3_r[r] <= acc2_r[r] * signed'({1'b0, mu_r[2]});
      if (valid_r[3]) acc4_r[r] <= scale(prod3_r[r]) + c1_r[r][3];
      if (valid_r[4]) prod5_r[r] <= acc4_r[r] * signed'({1'b0, mu_r[4]});
      if (valid_r[5]) acc6_r[r] <= bypass_r[5] ? c0_r[r][5] : scale(prod5_r[r]) + c0_r[r][5];
    end
  end

  // OUTPUT
  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      y_r.re <= round_sat(acc6_r[0]);
      y_r.im <= round_sat(acc6_r[1]);
    end
  end

  assign o_valid = valid_r[DEPTH-1];
  assign o_y = y_r;
  assign o_tag = tag_r[DEPTH-1];

endmodule
