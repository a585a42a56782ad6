// Frequency of the UW from the cross products of its 16-symbol sums.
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
  localparam int unsigned SEGS = SUBS / 2;  // 16-symbol sums

  typedef enum logic [2:0] {
    P_IDLE,
    P_SUM16,
    P_XPROD,
    P_XNORM,
    P_XLOAD,
    P_XWAIT
  } p_state_e;

  p_state_e p_state_r;
  logic [3:0] p_count_r;
  logic [3:0] xprod_issues;  // four products per segment pair
  logic signed [ACC_W:0] seg16_re_r[SEGS + 1];
  logic signed [ACC_W:0] seg16_im_r[SEGS + 1];
  logic [1:0] xp_part_r[2];  // rr, ii, ir or ri
  logic [1:0] xp_valid_r;
  wide_t x_re_r, x_im_r;
  logic [5:0] shift_r;
  logic [5:0] seg_shift_r;
  angle_t omega_r;
  omega_pi_t omega_pi_r;

  // L / 16 - 1 segment pairs, and 64 wraps to 3 in the two bits
  assign xprod_issues = {i_len[5:4] - 2'd1, 2'b00};

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p_state_r  <= P_IDLE;
      xp_valid_r <= '0;
    end else begin
      xp_valid_r <= {xp_valid_r[0], o_mul_valid};
      case (p_state_r)
        P_IDLE:  if (i_start) p_state_r <= P_SUM16;
        P_SUM16: p_state_r <= P_XPROD;
        P_XPROD: if (p_count_r == xprod_issues + 4'd1) p_state_r <= P_XNORM;
        P_XNORM: p_state_r <= P_XLOAD;
        P_XLOAD: p_state_r <= P_XWAIT;
        P_XWAIT: if (i_cordic_valid) p_state_r <= P_IDLE;
        default: p_state_r <= P_IDLE;
      endcase
    end
  end

  assign o_busy = p_state_r != P_IDLE;
  assign o_done = p_state_r == P_XWAIT && i_cordic_valid;

  // SEGMENT CROSS PRODUCTS
  // sum of S(j+1) conj(S(j)), one real product per clock on the shared
  // multiplier. The sums shift down by one per pair, so only the two
  // front registers feed the operand select.
  assign o_mul_valid = p_state_r == P_XPROD && p_count_r < xprod_issues;

  always_comb begin
    case (p_count_r[1:0])
      2'd0: begin
        o_mul_a = seg16_re_r[1];
        o_mul_b = seg16_re_r[0];
      end
      2'd1: begin
        o_mul_a = seg16_im_r[1];
        o_mul_b = seg16_im_r[0];
      end
      2'd2: begin
        o_mul_a = seg16_im_r[1];
        o_mul_b = seg16_re_r[0];
      end
      default: begin
        o_mul_a = seg16_re_r[1];
        o_mul_b = seg16_im_r[0];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      p_count_r <= '0;
      x_re_r <= '0;
      x_im_r <= '0;
    end
    if (p_state_r == P_XPROD) begin
      p_count_r <= p_count_r + 1'b1;
    end

    // 16-symbol sums from pairs of 8-symbol sums
    if (p_state_r == P_SUM16) begin
      for (int j = 0; j < SEGS; j++) begin
        seg16_re_r[j] <= (ACC_W + 1)'(i_seg_re[2*j]) + (ACC_W + 1)'(i_seg_re[2*j+1]);
        seg16_im_r[j] <= (ACC_W + 1)'(i_seg_im[2*j]) + (ACC_W + 1)'(i_seg_im[2*j+1]);
      end
      seg16_re_r[SEGS] <= '0;
      seg16_im_r[SEGS] <= '0;
    end
    if (o_mul_valid && p_count_r[1:0] == 2'd3) begin
      for (int j = 0; j < SEGS; j++) begin
        seg16_re_r[j] <= seg16_re_r[j+1];
        seg16_im_r[j] <= seg16_im_r[j+1];
      end
    end

    xp_part_r[0] <= p_count_r[1:0];
    xp_part_r[1] <= xp_part_r[0];
    if (xp_valid_r[1]) begin
      case (xp_part_r[1])
        2'd0, 2'd1: x_re_r <= x_re_r + WIDE_W'(i_product);
        2'd2: x_im_r <= x_im_r + WIDE_W'(i_product);
        default: x_im_r <= x_im_r - WIDE_W'(i_product);
      endcase
    end
  end

  // ANGLE
  always_ff @(posedge i_clk) begin
    if (p_state_r == P_XNORM) begin
      logic [WIDE_W-1:0] seg_bits;
      shift_r <= msb_of(magnitude_bits(x_re_r) | magnitude_bits(x_im_r));
      seg_bits = '0;
      for (int j = 0; j < SUBS; j++) begin
        seg_bits = seg_bits | magnitude_bits(WIDE_W'(i_seg_re[j])) |
            magnitude_bits(WIDE_W'(i_seg_im[j]));
      end
      seg_shift_r <= msb_of(seg_bits) > 6'd15 ? msb_of(seg_bits) - 6'd15 : 6'd0;
    end
    if (o_done) begin
      omega_r <= i_cordic_angle;
      omega_pi_r <= OMEGA_PI_W'((36'(i_cordic_angle) * 36'sd51472) >>> 14);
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
  assign unused_len = ^{i_len[6], i_len[3:0]};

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
