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

  // Largest values of the block words
  // The UW interpolator saturates z and s to 16 bits, which bounds every sum
  // behind it. No logic reads these, only assertions and the testbench.
  localparam longint UW_PRODUCT_MAX = 65536;  // z conj(u) or s conj(u), per rail
  localparam longint BLOCK_MAX = 8 * UW_PRODUCT_MAX;  // D_j, E_j
  localparam longint MOMENT_MAX = 32 * UW_PRODUCT_MAX;  // M_j, ME_j
  localparam longint OMEGA_PI_MAX = 823552;  // 2^17 51472 / 2^13
  localparam longint DEROT_MAX = BLOCK_MAX + MOMENT_MAX * OMEGA_PI_MAX / 64'sd4194304;
  localparam longint PAIR_MAX = 2 * DEROT_MAX;  // D'_j + E'_j, below 2^21
  localparam longint SQUARE_MAX = 2 * PAIR_MAX * PAIR_MAX;  // below 2^43
  localparam longint ENERGY_MAX = EST_SUBS * 2 * DEROT_MAX * DEROT_MAX;  // below 2^44
  localparam longint PAIR_ENERGY_MAX = EST_SUBS * SQUARE_MAX;  // below 2^46
  localparam longint ZS_MAX = 64 * 64'sd2147483648;  // sum of Re(z conj(s)), 2^37
  localparam longint DOT_MAX = EST_SUBS * 4 * DEROT_MAX * DEROT_MAX;  // 2 sum Re(D'_j conj(E'_j))
  localparam longint FIT_NUM_MAX = ZS_MAX + DOT_MAX / 32 + 1;  // below 2^40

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

  function automatic bit in_bound(input longint value, input longint limit);
    return value <= limit && value >= -limit;
  endfunction

endpackage
