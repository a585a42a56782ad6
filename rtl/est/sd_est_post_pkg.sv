// Types and helpers shared by the post-processing steps of the estimator.
package sd_est_post_pkg;
  import sd_est_pkg::*;

  localparam int unsigned CORDIC_W = 20;
  localparam int unsigned ANGLE_W = 18;
  localparam int unsigned WIDE_W = 54;
  localparam int unsigned LOG_W = 14;
  localparam int unsigned ENERGY_W = 44;
  localparam int unsigned PAIR_W = ENERGY_W + 2;  // sum of abs(D'_j + E'_j)^2
  localparam int unsigned GAIN_SQ_W = 18;
  localparam int unsigned OMEGA_PI_W = 22;
  localparam int unsigned MUL_W = ACC_W + 1;  // shared multiplier operands
  localparam int unsigned PRODUCT_W = 2 * MUL_W;

  typedef logic signed [CORDIC_W-1:0] cdata_t;
  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic signed [OMEGA_PI_W-1:0] omega_pi_t;  // pi omega, omega / 2 = omega_pi 2^-22 rad/symbol
  typedef logic signed [MUL_W-1:0] operand_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic [LOG_W-1:0] log_t;  // unsigned 6.8

  function automatic logic [5:0] msb_of(input logic [WIDE_W-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (value[i]) position = 6'(i);
    end
    return position;
  endfunction

  function automatic logic [WIDE_W-1:0] magnitude_bits(input wide_t value);
    return value < 0 ? WIDE_W'(-value) : WIDE_W'(value);
  endfunction

endpackage
