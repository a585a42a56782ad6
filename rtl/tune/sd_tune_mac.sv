// Tuner halfband MAC engine shared by the four stages of a lane.
module sd_tune_mac
  import sd_pkg::*;
  import sd_tune_pkg::*;
  import sd_tune_coef_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_issue,
    input  logic        [1:0] i_stage,   // 0..3 for stages 1..4
    input  logic              i_final,   // result leaves the tuner
    input  sample_tag_t       i_tag,
    input  hb_window_t        i_window,
    output logic              o_valid,
    output logic        [1:0] o_stage,
    output logic              o_final,
    output sample_tag_t       o_tag,
    output hb_entry_t         o_entry,   // internal format, for the next stage
    output cplx_t             o_data     // output format, for the lane
);

  localparam int unsigned PRE_W = HB_W + 1;
  localparam int unsigned PROD_W = PRE_W + HB_COEF_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned CENTRE_SHIFT = HB_COEF_FRAC - 1;  // centre tap is 1/2
  localparam int unsigned HIGH_W = SUM_W - CENTRE_SHIFT + 1;

  typedef struct packed {
    logic [1:0] stage;
    logic final_out;
    logic flag;
    sample_tag_t tag;
  } mac_tag_t;

  logic [4:0] valid_r;
  mac_tag_t [4:0] tag_r;
  mac_tag_t issue_tag;

  always_comb begin
    issue_tag.stage = i_stage;
    issue_tag.final_out = i_final;
    issue_tag.flag = i_window.flag;
    issue_tag.tag = i_tag;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[3:0], i_issue};
    end
  end

  // Each stage after the first changes only in the clock after its
  // predecessor loaded, so the later stages load in every clock.
  always_ff @(posedge i_clk) begin
    if (i_issue) tag_r[0] <= issue_tag;
    for (int i = 1; i < 5; i++) tag_r[i] <= tag_r[i-1];
  end

  // Both rails share the pipeline; rail 0 is re, rail 1 is im
  for (genvar rail = 0; rail < 2; rail++) begin : g_rail
    logic [3:0][PRE_W-1:0] pre_r;
    logic signed [HB_W-1:0] centre_a_r;
    logic [3:0][PROD_W-1:0] prod_r;
    logic signed [HB_W-1:0] centre_b_r;
    logic [1:0][PROD_W:0] pair_sum_r;
    logic signed [HB_W+1:0] centre_c_r;
    logic signed [SUM_W-1:0] sum_r;
    logic signed [HB_W+1:0] centre_d_r;
    logic signed [HIGH_W-1:0] high;
    logic signed [HB_W-1:0] result_hb_r;
    logic signed [SAMPLE_W-1:0] result_out_r;

    // Pre-add. Only this stage keeps an enable, because the window of stage 1
    // follows the mixer while the engine is idle. The stages behind it change
    // only in the clock after an issue, like the tag pipeline.
    always_ff @(posedge i_clk) begin
      if (i_issue) begin
        for (int i = 0; i < 4; i++) begin
          if (rail == 0) pre_r[i] <= extend(i_window.newer[i].re) + extend(i_window.older[i].re);
          else pre_r[i] <= extend(i_window.newer[i].im) + extend(i_window.older[i].im);
        end
        centre_a_r <= (rail == 0) ? i_window.centre.re : i_window.centre.im;
      end
    end

    // Multiply. Operands are sign-extended by hand, because Verilator 5.052
    // zero-extends a signed operand of some wider products.
    logic [3:0][PROD_W-1:0] pre_wide;
    logic [3:0][PROD_W-1:0] coef_wide;

    always_comb begin
      for (int i = 0; i < 4; i++) begin
        pre_wide[i]  = {{(PROD_W - PRE_W) {pre_r[i][PRE_W-1]}}, pre_r[i]};
        coef_wide[i] = {{(PROD_W - HB_COEF_W) {HB_COEF[i][HB_COEF_W-1]}}, HB_COEF[i]};
      end
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < 4; i++) prod_r[i] <= pre_wide[i] * coef_wide[i];
      centre_b_r <= centre_a_r;
    end

    // Pair sums, and the rounding constant folded into the centre tap: half
    // an LSB is 1 << 17 for the internal format and 1 << 18 for the output.
    always_ff @(posedge i_clk) begin
      pair_sum_r[0] <= {prod_r[0][PROD_W-1], prod_r[0]} + {prod_r[1][PROD_W-1], prod_r[1]};
      pair_sum_r[1] <= {prod_r[2][PROD_W-1], prod_r[2]} + {prod_r[3][PROD_W-1], prod_r[3]};
      centre_c_r <= {{2{centre_b_r[HB_W-1]}}, centre_b_r} + (tag_r[1].final_out ? (HB_W + 2)'(2) : (HB_W + 2)'(1));
    end

    always_ff @(posedge i_clk) begin
      sum_r <= {pair_sum_r[0][PROD_W], pair_sum_r[0]} + {pair_sum_r[1][PROD_W], pair_sum_r[1]};
      centre_d_r <= centre_c_r;
    end

    // Centre and rounding touch only the bits above 2^17
    assign high = {sum_r[SUM_W-1], sum_r[SUM_W-1:CENTRE_SHIFT]}
        + {{(HIGH_W - HB_W - 2) {centre_d_r[HB_W+1]}}, centre_d_r};

    always_ff @(posedge i_clk) begin
      result_hb_r  <= sat_hb(high >>> 1);
      result_out_r <= sat_out(high >>> 2);
    end

    if (rail == 0) begin : g_re
      assign o_entry.re = result_hb_r;
      assign o_data.re  = result_out_r;
    end else begin : g_im
      assign o_entry.im = result_hb_r;
      assign o_data.im  = result_out_r;
    end
  end

  function automatic logic [PRE_W-1:0] extend(input logic [HB_W-1:0] value);
    return {value[HB_W-1], value};
  endfunction

  function automatic logic signed [HB_W-1:0] sat_hb(input logic signed [HIGH_W-1:0] value);
    if (value > HIGH_W'((1 <<< (HB_W - 1)) - 1)) return {1'b0, {(HB_W - 1) {1'b1}}};
    if (value < -HIGH_W'(1 <<< (HB_W - 1))) return {1'b1, {(HB_W - 1) {1'b0}}};
    return HB_W'(value);
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat_out(input logic signed [HIGH_W-1:0] value);
    if (value > HIGH_W'((1 <<< (SAMPLE_W - 1)) - 1)) return {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    if (value < -HIGH_W'(1 <<< (SAMPLE_W - 1))) return {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    return SAMPLE_W'(value);
  endfunction

  assign o_valid = valid_r[4];
  assign o_stage = tag_r[4].stage;
  assign o_final = tag_r[4].final_out;
  assign o_tag = tag_r[4].tag;
  assign o_entry.flag = tag_r[4].flag;

endmodule
