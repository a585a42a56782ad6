// Frequency of the UW from the weighted cross products of its 8-symbol blocks.
module sd_est_post_frequency
  import sd_est_pkg::*;
  import sd_est_post_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    output logic                     o_busy,
    output logic                     o_done,
    input  logic      [         6:0] i_len,
    input  acc_t      [EST_SUBS-1:0] i_seg_re,        // D_j
    input  acc_t      [EST_SUBS-1:0] i_seg_im,
    output logic                     o_mul_valid,
    output operand_t                 o_mul_a,
    output operand_t                 o_mul_b,
    input  product_t                 i_product,
    output logic                     o_cordic_valid,
    output cdata_t                   o_cordic_x,
    output cdata_t                   o_cordic_y,
    input  logic                     i_cordic_valid,
    input  angle_t                   i_cordic_angle,
    output angle_t                   o_omega,         // phase advance over one segment
    output omega_pi_t                o_omega_pi,
    output logic      [         5:0] o_seg_shift      // block sums to the CORDIC width
);

  localparam int unsigned SUBS = EST_SUBS;
  localparam int unsigned BLOCK_IDX_W = $clog2(SUBS);

  typedef enum logic [2:0] {
    P_IDLE,
    P_XPROD,
    P_XNORM,
    P_XLOAD,
    P_XWAIT
  } p_state_e;

  p_state_e p_state_r;
  logic [5:0] p_count_r;
  logic [5:0] xprod_issues;  // four products per block pair
  logic [BLOCK_IDX_W-1:0] pair_index;  // D_j and D_j+1 at the multiplier
  logic [1:0] xp_part_r[3];  // rr, ii, ir or ri
  logic [4:0] xp_weight_r[2];
  wide_t xp_weighted_r;
  logic [2:0] xp_valid_r;
  wide_t x_re_r, x_im_r;
  logic [5:0] shift_r;
  logic [5:0] seg_shift_r;
  angle_t omega_r;
  omega_pi_t omega_pi_r;

  // four products for each of the L / 8 - 1 block pairs
  assign xprod_issues = i_len[6:1] - 6'd4;
  assign pair_index = p_count_r[BLOCK_IDX_W+1:2];

  // Weight (j + 1) (N - 1 - j) of pair j of N = L / 8 blocks
  function automatic logic [4:0] pair_weight(input logic [3:0] blocks, input logic [2:0] pair);
    case ({blocks, pair})
      {4'd4, 3'd1}: return 5'd4;
      {4'd4, 3'd0}, {4'd4, 3'd2}: return 5'd3;
      {4'd6, 3'd0}, {4'd6, 3'd4}: return 5'd5;
      {4'd6, 3'd1}, {4'd6, 3'd3}: return 5'd8;
      {4'd6, 3'd2}: return 5'd9;
      {4'd8, 3'd0}, {4'd8, 3'd6}: return 5'd7;
      {4'd8, 3'd1}, {4'd8, 3'd5}: return 5'd12;
      {4'd8, 3'd2}, {4'd8, 3'd4}: return 5'd15;
      default: return 5'd16;
    endcase
  endfunction

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r  <= P_IDLE;
      xp_valid_r <= '0;
    end else begin
      xp_valid_r <= {xp_valid_r[1:0], o_mul_valid};
      case (p_state_r)
        P_IDLE:  if (i_start) p_state_r <= P_XPROD;
        P_XPROD: if (p_count_r == xprod_issues + 6'd2) p_state_r <= P_XNORM;
        P_XNORM: p_state_r <= P_XLOAD;
        P_XLOAD: p_state_r <= P_XWAIT;
        P_XWAIT: if (i_cordic_valid) p_state_r <= P_IDLE;
        default: p_state_r <= P_IDLE;
      endcase
    end
  end

  assign o_busy = p_state_r != P_IDLE;
  assign o_done = p_state_r == P_XWAIT && i_cordic_valid;

  // BLOCK CROSS PRODUCTS
  // sum of w_j D(j+1) conj(D(j)), one real product per clock on the shared
  // multiplier, with w_j = (j + 1) (N - 1 - j) for N blocks. With these
  // weights the angle is close to the least-squares slope of the block
  // phases, within 5 % of the bound in RMS, where cross products of
  // 16-symbol sums lose up to 17 % at L = 32. The operands are selected
  // from the block arrays, which hold still until the CORDIC returns.
  assign o_mul_valid = p_state_r == P_XPROD && p_count_r < xprod_issues;

  always_comb begin
    case (p_count_r[1:0])
      2'd0: begin
        o_mul_a = operand_t'(i_seg_re[pair_index+1'b1]);
        o_mul_b = operand_t'(i_seg_re[pair_index]);
      end
      2'd1: begin
        o_mul_a = operand_t'(i_seg_im[pair_index+1'b1]);
        o_mul_b = operand_t'(i_seg_im[pair_index]);
      end
      2'd2: begin
        o_mul_a = operand_t'(i_seg_im[pair_index+1'b1]);
        o_mul_b = operand_t'(i_seg_re[pair_index]);
      end
      default: begin
        o_mul_a = operand_t'(i_seg_re[pair_index+1'b1]);
        o_mul_b = operand_t'(i_seg_im[pair_index]);
      end
    endcase
  end

  // weighted product
  // Each weight is 2^a plus 0, 1 or 4, or 2^a less 1, so one adder behind
  // two shift multiplexers forms w p.
  typedef enum logic [1:0] {
    MINOR_NONE,
    MINOR_ONE,
    MINOR_FOUR
  } minor_e;

  logic [1:0] major_shift;  // 2^(major_shift + 1)
  minor_e minor_select;
  logic minor_subtract;
  wide_t product_wide;
  wide_t major_term;
  wide_t minor_term;
  wide_t weighted;

  always_comb begin
    minor_subtract = 1'b0;
    case (xp_weight_r[1])
      5'd3: begin
        major_shift  = 2'd0;
        minor_select = MINOR_ONE;
      end
      5'd4: begin
        major_shift  = 2'd1;
        minor_select = MINOR_NONE;
      end
      5'd5: begin
        major_shift  = 2'd1;
        minor_select = MINOR_ONE;
      end
      5'd7: begin
        major_shift = 2'd2;
        minor_select = MINOR_ONE;
        minor_subtract = 1'b1;
      end
      5'd8: begin
        major_shift  = 2'd2;
        minor_select = MINOR_NONE;
      end
      5'd9: begin
        major_shift  = 2'd2;
        minor_select = MINOR_ONE;
      end
      5'd12: begin
        major_shift  = 2'd2;
        minor_select = MINOR_FOUR;
      end
      5'd15: begin
        major_shift = 2'd3;
        minor_select = MINOR_ONE;
        minor_subtract = 1'b1;
      end
      default: begin
        major_shift  = 2'd3;
        minor_select = MINOR_NONE;
      end
    endcase
  end

  assign product_wide = wide_t'(i_product);

  always_comb begin
    case (major_shift)
      2'd0: major_term = product_wide <<< 1;
      2'd1: major_term = product_wide <<< 2;
      2'd2: major_term = product_wide <<< 3;
      default: major_term = product_wide <<< 4;
    endcase
    case (minor_select)
      MINOR_ONE: minor_term = product_wide;
      MINOR_FOUR: minor_term = product_wide <<< 2;
      default: minor_term = '0;
    endcase
  end

  assign weighted = major_term + (minor_term ^ {WIDE_W{minor_subtract}}) + WIDE_W'(minor_subtract);

  // cross product sums, one adder for both
  logic  x_subtract;
  wide_t x_held;
  wide_t x_sum;

  assign x_subtract = xp_part_r[2] == 2'd3;
  assign x_held = xp_part_r[2][1] ? x_im_r : x_re_r;
  assign x_sum = x_held + (xp_weighted_r ^ {WIDE_W{x_subtract}}) + WIDE_W'(x_subtract);

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      p_count_r <= '0;
      x_re_r <= '0;
      x_im_r <= '0;
    end
    if (p_state_r == P_XPROD) begin
      p_count_r <= p_count_r + 1'b1;
    end

    xp_part_r[0] <= p_count_r[1:0];
    xp_part_r[1] <= xp_part_r[0];
    xp_part_r[2] <= xp_part_r[1];
    xp_weight_r[0] <= pair_weight(i_len[6:3], p_count_r[4:2]);
    xp_weight_r[1] <= xp_weight_r[0];
    if (xp_valid_r[1]) begin
      xp_weighted_r <= weighted;
    end
    if (xp_valid_r[2]) begin
      if (xp_part_r[2][1]) begin
        x_im_r <= x_sum;
      end else begin
        x_re_r <= x_sum;
      end
    end
  end

  // ANGLE
  // The negation of a block sum is taken at the width of the sum, where
  // -(-2^23) reads correctly as unsigned.
  function automatic logic [ACC_W-1:0] block_magnitude(input acc_t value);
    return value < 0 ? ACC_W'(-value) : ACC_W'(value);
  endfunction

  always_ff @(posedge i_clk) begin
    if (p_state_r == P_XNORM) begin
      logic [ACC_W-1:0] seg_bits;
      shift_r <= msb_of(magnitude_bits(x_re_r) | magnitude_bits(x_im_r));
      seg_bits = '0;
      for (int j = 0; j < SUBS; j++) begin
        seg_bits = seg_bits | block_magnitude(i_seg_re[j]) | block_magnitude(i_seg_im[j]);
      end
      seg_shift_r <= msb_of(WIDE_W'(seg_bits)) > 6'd15 ? msb_of(WIDE_W'(seg_bits)) - 6'd15 : 6'd0;
    end
    // The cross products span 8 symbols, omega the 16 of a segment.
    if (o_done) begin
      omega_r <= i_cordic_angle <<< 1;
      omega_pi_r <= OMEGA_PI_W'((36'(i_cordic_angle) * 36'sd51472) >>> 13);
    end
  end

  // the cross product sum on the CORDIC, in vectoring mode
  logic [5:0] down;

  assign down = shift_r > 6'd16 ? shift_r - 6'd16 : 6'd0;
  assign o_cordic_valid = p_state_r == P_XLOAD;
  assign o_cordic_x = CORDIC_W'(x_re_r >>> down);
  assign o_cordic_y = CORDIC_W'(x_im_r >>> down);

  assign o_omega = omega_r;
  assign o_omega_pi = omega_pi_r;
  assign o_seg_shift = seg_shift_r;

  logic unused_len;
  assign unused_len = i_len[0];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> p_state_r == P_IDLE)
  else $error("frequency step started while busy");

  a_done_ends_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> p_state_r == P_IDLE)
  else $error("frequency step went on after its end");

  a_products_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xp_valid_r[1] |-> p_state_r == P_XPROD)
  else $error("cross product arrived after the cross product sum was taken");

  a_cordic_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cordic_valid && o_busy |-> p_state_r == P_XWAIT)
  else $error("CORDIC result outside the frequency wait");
`endif

endmodule
