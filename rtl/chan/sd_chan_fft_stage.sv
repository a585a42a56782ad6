// One radix-2 stage of the 2-parallel MDC FFT: commutator, butterfly and twiddle.
module sd_chan_fft_stage
  import sd_chan_coeffs_pkg::*;
  import sd_chan_pkg::*;
#(
    parameter int unsigned IN_W = BRANCH_W,
    parameter int unsigned DELAY = 0,  // commutator delay in items, 0 for the first stage
    parameter twiddle_e TWIDDLE = TWIDDLE_NONE,
    parameter int unsigned STEP = 1,  // table index per phase
    parameter bit USE_SWAP = 1'b0,
    localparam int unsigned OUT_W = IN_W + 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic        [VALID_COPIES-1:0] i_valid,     // copies for the four rails
    input  tag_t                           i_tag,
    input  logic signed [        IN_W-1:0] i_upper_re,
    input  logic signed [        IN_W-1:0] i_upper_im,
    input  logic signed [        IN_W-1:0] i_lower_re,
    input  logic signed [        IN_W-1:0] i_lower_im,
    output logic        [VALID_COPIES-1:0] o_valid,
    output tag_t                           o_tag,
    output logic signed [       OUT_W-1:0] o_upper_re,
    output logic signed [       OUT_W-1:0] o_upper_im,
    output logic signed [       OUT_W-1:0] o_lower_re,
    output logic signed [       OUT_W-1:0] o_lower_im
);

  localparam int unsigned ROTATION_W = OUT_W + TWIDDLE_W + 1;
  localparam int unsigned HALVES_W = ROTATION_W - TWIDDLE_FRAC + 1;

  // Valid copy c loads the commutator line of one rail and path. The
  // butterfly and twiddle registers load every clock and are read only in
  // the clock their valid marks.
  localparam int unsigned LOWER_RE = 0;
  localparam int unsigned LOWER_IM = 1;
  localparam int unsigned UPPER_RE = 2;
  localparam int unsigned UPPER_IM = 3;

  logic signed [IN_W-1:0] upper_re;
  logic signed [IN_W-1:0] upper_im;
  logic signed [IN_W-1:0] lower_re;
  logic signed [IN_W-1:0] lower_im;
  tag_t pair_tag;

  // COMMUTATOR
  // The lower input waits DELAY items, the switch crosses over for the second
  // half of every 2 * DELAY items, and the upper output waits DELAY items more.
  // Each pair then holds two items of one frame, DELAY apart.
  if (DELAY > 0) begin : g_commutator
    localparam int unsigned CROSS_BIT = $clog2(DELAY);

    logic signed [IN_W-1:0] lower_re_r[DELAY];
    logic signed [IN_W-1:0] lower_im_r[DELAY];
    logic signed [IN_W-1:0] upper_re_r[DELAY];
    logic signed [IN_W-1:0] upper_im_r[DELAY];
    tag_t tag_r[DELAY];
    logic crossed;

    assign crossed = i_tag.phase[CROSS_BIT];

    always_ff @(posedge i_clk) begin
      if (i_valid[LOWER_RE]) begin
        lower_re_r[0] <= i_lower_re;
        for (int k = 1; k < DELAY; k++) begin
          lower_re_r[k] <= lower_re_r[k-1];
        end
      end
      if (i_valid[LOWER_IM]) begin
        lower_im_r[0] <= i_lower_im;
        for (int k = 1; k < DELAY; k++) begin
          lower_im_r[k] <= lower_im_r[k-1];
        end
      end
      if (i_valid[UPPER_RE]) begin
        upper_re_r[0] <= crossed ? lower_re_r[DELAY-1] : i_upper_re;
        for (int k = 1; k < DELAY; k++) begin
          upper_re_r[k] <= upper_re_r[k-1];
        end
      end
      if (i_valid[UPPER_IM]) begin
        upper_im_r[0] <= crossed ? lower_im_r[DELAY-1] : i_upper_im;
        for (int k = 1; k < DELAY; k++) begin
          upper_im_r[k] <= upper_im_r[k-1];
        end
      end
    end

    // The tag line starts with ok low, so the pairs formed while it fills are
    // never marked valid.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int k = 0; k < DELAY; k++) begin
          tag_r[k] <= '0;
        end
      end else if (i_valid[LOWER_RE]) begin
        tag_r[0] <= i_tag;
        for (int k = 1; k < DELAY; k++) begin
          tag_r[k] <= tag_r[k-1];
        end
      end
    end

    assign upper_re = upper_re_r[DELAY-1];
    assign upper_im = upper_im_r[DELAY-1];
    assign lower_re = crossed ? i_upper_re : lower_re_r[DELAY-1];
    assign lower_im = crossed ? i_upper_im : lower_im_r[DELAY-1];
    assign pair_tag = tag_r[DELAY-1];
  end else begin : g_direct
    assign upper_re = i_upper_re;
    assign upper_im = i_upper_im;
    assign lower_re = i_lower_re;
    assign lower_im = i_lower_im;
    assign pair_tag = i_tag;
  end

  // BUTTERFLY
  logic signed [OUT_W-1:0] sum_re_r;
  logic signed [OUT_W-1:0] sum_im_r;
  logic signed [OUT_W-1:0] diff_re_r;
  logic signed [OUT_W-1:0] diff_im_r;
  logic [VALID_COPIES-1:0] butterfly_valid_r;
  tag_t butterfly_tag_r;
  logic negate;
  logic rotate;

  // Stage 1 swaps the pair on odd frames and for the phases that carry branch
  // p + 8 first, which only flips the sign of the difference.
  assign negate = USE_SWAP && pair_tag.swap;
  assign rotate = (TWIDDLE == TWIDDLE_MINUS_J) && pair_tag.phase[0];

  always_ff @(posedge i_clk) begin
    sum_re_r <= OUT_W'(upper_re) + OUT_W'(lower_re);
    sum_im_r <= OUT_W'(upper_im) + OUT_W'(lower_im);
    if (rotate) begin
      diff_re_r <= OUT_W'(upper_im) - OUT_W'(lower_im);
      diff_im_r <= OUT_W'(lower_re) - OUT_W'(upper_re);
    end else if (negate) begin
      diff_re_r <= OUT_W'(lower_re) - OUT_W'(upper_re);
      diff_im_r <= OUT_W'(lower_im) - OUT_W'(upper_im);
    end else begin
      diff_re_r <= OUT_W'(upper_re) - OUT_W'(lower_re);
      diff_im_r <= OUT_W'(upper_im) - OUT_W'(lower_im);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      butterfly_valid_r <= '0;
      butterfly_tag_r   <= '0;
    end else begin
      butterfly_valid_r <= i_valid;
      butterfly_tag_r   <= pair_tag;
    end
  end

  if (TWIDDLE == TWIDDLE_TABLE) begin : g_twiddle
    logic signed [TWIDDLE_W-1:0] twiddle_re_r;
    logic signed [TWIDDLE_W-1:0] twiddle_im_r;
    logic [TWIDDLE_INDEX_W-1:0] twiddle_index;
    logic signed [ROTATION_W-1:0] product_rr_r;
    logic signed [ROTATION_W-1:0] product_ii_r;
    logic signed [ROTATION_W-1:0] product_ri_r;
    logic signed [ROTATION_W-1:0] product_ir_r;
    logic signed [OUT_W-1:0] sum_re_d_r;
    logic signed [OUT_W-1:0] sum_im_d_r;
    logic signed [HALVES_W-1:0] rotated_re;  // half output LSBs
    logic signed [HALVES_W-1:0] rotated_im;
    logic signed [HALVES_W-1:0] rounded_re;
    logic signed [HALVES_W-1:0] rounded_im;
    logic [VALID_COPIES-1:0] product_valid_r;
    logic [VALID_COPIES-1:0] sum_valid_r;
    tag_t tag_r[2];

    // TWIDDLE SELECT
    assign twiddle_index = TWIDDLE_INDEX_W'(int'(pair_tag.phase) * STEP);

    always_ff @(posedge i_clk) begin
      twiddle_re_r <= TWIDDLE_RE[twiddle_index];
      twiddle_im_r <= TWIDDLE_IM[twiddle_index];
    end

    // PRODUCTS
    always_ff @(posedge i_clk) begin
      product_rr_r <= ROTATION_W'(diff_re_r * twiddle_re_r);
      product_ri_r <= ROTATION_W'(diff_re_r * twiddle_im_r);
      product_ii_r <= ROTATION_W'(diff_im_r * twiddle_im_r);
      product_ir_r <= ROTATION_W'(diff_im_r * twiddle_re_r);
      sum_re_d_r   <= sum_re_r;
      sum_im_d_r   <= sum_im_r;
    end

    // SUMS
    // Round half up as one add and a narrow increment: adding 1 to the sum
    // in units of half an output LSB and dropping that bit is the same.
    assign rotated_re = HALVES_W'((product_rr_r - product_ii_r) >>> (TWIDDLE_FRAC - 1));
    assign rotated_im = HALVES_W'((product_ri_r + product_ir_r) >>> (TWIDDLE_FRAC - 1));
    assign rounded_re = rotated_re + HALVES_W'(1);
    assign rounded_im = rotated_im + HALVES_W'(1);

    always_ff @(posedge i_clk) begin
      o_upper_re <= sum_re_d_r;
      o_upper_im <= sum_im_d_r;
      o_lower_re <= rounded_re[1+:OUT_W];
      o_lower_im <= rounded_im[1+:OUT_W];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        product_valid_r <= '0;
        sum_valid_r <= '0;
        tag_r[0] <= '0;
        tag_r[1] <= '0;
      end else begin
        product_valid_r <= butterfly_valid_r;
        sum_valid_r <= product_valid_r;
        tag_r[0] <= butterfly_tag_r;
        tag_r[1] <= tag_r[0];
      end
    end

    assign o_valid = sum_valid_r;
    assign o_tag   = tag_r[1];

`ifndef SYNTHESIS
    a_rotated_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        product_valid_r[LOWER_RE] |-> ((rounded_re >>> OUT_W) == 0 || (rounded_re >>> OUT_W) == -1)
        && ((rounded_im >>> OUT_W) == 0 || (rounded_im >>> OUT_W) == -1));
`endif
  end else begin : g_plain
    assign o_valid = butterfly_valid_r;
    assign o_tag = butterfly_tag_r;
    assign o_upper_re = sum_re_r;
    assign o_upper_im = sum_im_r;
    assign o_lower_re = diff_re_r;
    assign o_lower_im = diff_im_r;
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  // Every pair leaves the commutator DELAY items behind the input.
  a_pair_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid[LOWER_RE] && pair_tag.ok |-> pair_tag.phase == i_tag.phase - PHASE_W'(DELAY));
  a_pair_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[LOWER_RE] && pair_tag.ok |-> i_tag.ok);
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid == {VALID_COPIES{i_valid[0]}} && butterfly_valid_r == {VALID_COPIES{butterfly_valid_r[0]}});
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> butterfly_valid_r == '0);
`endif

endmodule
