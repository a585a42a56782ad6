// Channelizer branch pair: 24 coefficient products and two 12-term adder trees.
module sd_chan_mac
  import sd_pkg::*;
  import sd_chan_coeffs_pkg::*;
  import sd_chan_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  tag_t                       i_tag,
    input  cplx_t   [  CHAIN_TAPS-1:0] i_data,
    input  coef_t   [  CHAIN_TAPS-1:0] i_coef,
    output logic    [VALID_COPIES-1:0] o_valid,  // copies for the FFT rails
    output tag_t                       o_tag,
    output branch_t                    o_low,    // branch p, even taps
    output branch_t                    o_high    // branch p + 8, odd taps
);

  localparam int unsigned GROUPS = 2;
  localparam int unsigned RAILS = 2;
  localparam int unsigned TERMS = CHAIN_TAPS / GROUPS;
  localparam int unsigned STAGES = 5;
  localparam int unsigned LEVEL1 = (TERMS + 1) / 2;
  localparam int unsigned LEVEL2 = (LEVEL1 + 1) / 2;
  localparam int unsigned LEVEL3_INPUTS = 3;  // the rounding constant takes the fourth
  localparam logic signed [BRANCH_SUM_W-1:0] ROUND = BRANCH_SUM_W'(1) <<< (BRANCH_SHIFT - 1);

  typedef logic signed [BRANCH_SUM_W-1:0] sum_t;

  logic [STAGES-1:0] valid_r;
  tag_t tag_r[STAGES];

  sum_t product_r[GROUPS][RAILS][TERMS];
  sum_t level1_r[GROUPS][RAILS][LEVEL1];
  sum_t level2_r[GROUPS][RAILS][LEVEL2];
  sum_t level3_r[GROUPS][RAILS][2];
  sum_t total[GROUPS][RAILS];
  sum_t product_pad[GROUPS][RAILS][2*LEVEL1];
  sum_t level1_pad[GROUPS][RAILS][2*LEVEL2];
  sum_t level2_pad[GROUPS][RAILS][LEVEL3_INPUTS];

  if (LEVEL2 > LEVEL3_INPUTS) begin : g_size_check
    $error("sd_chan_mac: at most 12 terms per adder tree");
  end

  // VALID AND TAG PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      for (int s = 0; s < STAGES; s++) begin
        tag_r[s] <= '0;
      end
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
      tag_r[0] <= i_tag;
      for (int s = 1; s < STAGES; s++) begin
        tag_r[s] <= tag_r[s-1];
      end
    end
  end

  // PRODUCTS
  // The products, the adder tree and the branch outputs load every clock and
  // are read only in the clock their valid marks.
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int k = 0; k < TERMS; k++) begin
        product_r[g][0][k] <= BRANCH_SUM_W'(i_data[GROUPS*k+g].re * i_coef[GROUPS*k+g]);
        product_r[g][1][k] <= BRANCH_SUM_W'(i_data[GROUPS*k+g].im * i_coef[GROUPS*k+g]);
      end
    end
  end

  // TREE INPUTS
  // Entries past the end of a level read zero. This only happens with fewer
  // taps per branch than the chip has.
  for (genvar g = 0; g < GROUPS; g++) begin : g_pad
    for (genvar r = 0; r < RAILS; r++) begin : g_rail
      for (genvar k = 0; k < 2 * LEVEL1; k++) begin : g_product
        if (k < TERMS) begin : g_used
          assign product_pad[g][r][k] = product_r[g][r][k];
        end else begin : g_zero
          assign product_pad[g][r][k] = '0;
        end
      end
      for (genvar k = 0; k < 2 * LEVEL2; k++) begin : g_level1
        if (k < LEVEL1) begin : g_used
          assign level1_pad[g][r][k] = level1_r[g][r][k];
        end else begin : g_zero
          assign level1_pad[g][r][k] = '0;
        end
      end
      for (genvar k = 0; k < LEVEL3_INPUTS; k++) begin : g_level2
        if (k < LEVEL2) begin : g_used
          assign level2_pad[g][r][k] = level2_r[g][r][k];
        end else begin : g_zero
          assign level2_pad[g][r][k] = '0;
        end
      end
    end
  end

  // ADDER TREE
  // The rounding constant rides on the odd leg of the third level.
  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int r = 0; r < RAILS; r++) begin
        for (int k = 0; k < LEVEL1; k++) begin
          level1_r[g][r][k] <= product_pad[g][r][2*k] + product_pad[g][r][2*k+1];
        end
        for (int k = 0; k < LEVEL2; k++) begin
          level2_r[g][r][k] <= level1_pad[g][r][2*k] + level1_pad[g][r][2*k+1];
        end
        level3_r[g][r][0] <= level2_pad[g][r][0] + level2_pad[g][r][1];
        level3_r[g][r][1] <= level2_pad[g][r][2] + ROUND;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int r = 0; r < RAILS; r++) begin
        total[g][r] = level3_r[g][r][0] + level3_r[g][r][1];
      end
    end
  end

  // BRANCH OUTPUTS
  always_ff @(posedge i_clk) begin
    o_low.re  <= total[0][0][BRANCH_SHIFT+:BRANCH_W];
    o_low.im  <= total[0][1][BRANCH_SHIFT+:BRANCH_W];
    o_high.re <= total[1][0][BRANCH_SHIFT+:BRANCH_W];
    o_high.im <= total[1][1][BRANCH_SHIFT+:BRANCH_W];
  end

  for (genvar c = 0; c < VALID_COPIES; c++) begin : g_out_valid
    sd_chan_copy u_copy (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (valid_r[3]),
        .o_data (o_valid[c])
    );
  end

  assign o_tag = tag_r[4];

`ifndef SYNTHESIS
  // ASSERTIONS
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == {VALID_COPIES{valid_r[4]}});
  // The exact sum of the products, checked against the range that the
  // wrapped adder tree can hold.
  localparam int unsigned EXACT_W = PRODUCT_W + $clog2(TERMS + 1) + 1;

  typedef logic signed [EXACT_W-1:0] exact_t;

  exact_t exact_total[GROUPS][RAILS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      for (int r = 0; r < RAILS; r++) begin
        exact_total[g][r] = EXACT_W'(ROUND);
        for (int k = 0; k < TERMS; k++) begin
          exact_total[g][r] += EXACT_W'(product_r[g][r][k]);
        end
      end
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_range
    for (genvar r = 0; r < RAILS; r++) begin : g_rail
      a_branch_fits :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          valid_r[0] |-> (exact_total[g][r] >>> (BRANCH_SUM_W - 1)) == 0
          || (exact_total[g][r] >>> (BRANCH_SUM_W - 1)) == -1);
    end
  end
`endif

endmodule
