// Max-log LLR demapper.
module sd_map
  import sd_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  sym_item_t  i_sym,
    input  map_hdr_t   i_hdr,
    output llr_item_t  o_llr,
    output dma_hdr_t   o_hdr,
    output burst_end_t o_end
);

  localparam int unsigned FRAC = 8;  // fraction bits of the metrics, in sample LSBs
  localparam int unsigned DIAG_K_W = 25;  // signed coefficient
  localparam logic signed [DIAG_K_W-1:0] DIAG_K = 25'sd11863283;  // 2^24 / sqrt(2)
  localparam int unsigned DIAG_FRAC = 24;
  localparam int unsigned PAIR_W = SAMPLE_W + 1;  // x + y, x - y
  localparam int unsigned DIAG_PROD_W = PAIR_W + DIAG_K_W;
  localparam int unsigned SOFT_W = SAMPLE_W + 1 + FRAC;  // x, y, s, d
  localparam int unsigned LAMBDA_W = SOFT_W + 2;
  localparam int unsigned MANT_W = 16;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned PRODUCT_W = LAMBDA_W + MANT_W + 1;
  localparam int unsigned SCALED_W = PRODUCT_W - (FRAC - 1);  // one fraction bit left
  localparam int unsigned ROUND_W = 8;  // LLR with one extra bit before rounding
  localparam int unsigned STAGES = 7;
  localparam int unsigned BITS_MAX = 3;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [DIAG_PROD_W-1:0] diag_prod_t;
  typedef logic signed [SOFT_W-1:0] metric_t;
  typedef logic signed [SOFT_W:0] quad_t;
  typedef logic signed [LAMBDA_W-1:0] lambda_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [ROUND_W-1:0] half_t;
  typedef logic signed [LLR_W-1:0] llr_t;

  typedef struct packed {
    carrier_t carrier;
    logic first;
    logic last;
    logic dropped;
  } tag_t;

  function automatic metric_t max_of(input metric_t a, input metric_t b);
    return (a >= b) ? a : b;
  endfunction

  function automatic metric_t min_of(input metric_t a, input metric_t b);
    return (a <= b) ? a : b;
  endfunction

  function automatic metric_t abs_of(input metric_t a);
    return a[SOFT_W-1] ? -a : a;
  endfunction

  // floor(p 2^-e) saturated to 8 bits
  function automatic half_t scale_down(input scaled_t product, input logic [EXP_W-1:0] exponent);
    scaled_t shifted;
    shifted = product >>> exponent;
    if (shifted > scaled_t'(127)) return half_t'(127);
    if (shifted < scaled_t'(-128)) return half_t'(-128);
    return half_t'(shifted);
  endfunction

  // round half up and saturate to 6 or 4 bits, 4-bit LLRs sign-extended
  function automatic llr_t finish(input half_t half, input logic llr6);
    logic signed [ROUND_W:0] rounded;
    rounded = ((ROUND_W + 1)'(half) + 9'sd1) >>> 1;
    if (llr6) begin
      if (rounded > 9'sd31) return 6'sd31;
      if (rounded < -9'sd32) return -6'sd32;
    end else begin
      if (rounded > 9'sd7) return 6'sd7;
      if (rounded < -9'sd8) return -6'sd8;
    end
    return llr_t'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // BURST SETTINGS
  // ---------------------------------------------------------------------------
  logic [LANE_CH_W-1:0] in_channel;
  tag_t in_tag;
  mod_t mod_r[LANE_CHANNELS];
  logic [LANE_CHANNELS-1:0] llr6_r;
  logic [MANT_W-1:0] mant_r[LANE_CHANNELS];
  logic [EXP_W-1:0] exponent_r[LANE_CHANNELS];

  assign in_channel = i_sym.carrier[LANE_CH_W-1:0];

  assign in_tag = '{
          carrier: i_sym.carrier,
          first: i_sym.first,
          last: i_sym.last,
          dropped: i_sym.dropped
      };

  // M5 and M7 read the settings by their item's carrier. A first item never
  // finds an older item of its carrier in the pipeline, because sd_est spaces
  // the items of a carrier by TRK_LOOP_LATENCY clocks.
  always_ff @(posedge i_clk) begin
    if (i_sym.valid && i_sym.first) begin
      mod_r[in_channel] <= i_hdr.desc.modulation;
      llr6_r[in_channel] <= i_hdr.desc.llr6;
      mant_r[in_channel] <= i_hdr.llr_mant;
      exponent_r[in_channel] <= i_hdr.llr_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // TAGS AND HEADER
  // ---------------------------------------------------------------------------
  // Tags and stage registers load in every clock and are read only under
  // valid_r. SG13G2 has no enable flop, and a held register would need a
  // feedback mux and a hold buffer on it. Only the burst settings hold their
  // values.
  logic [STAGES-1:0] valid_r;
  tag_t tag_r[STAGES-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[STAGES-2:0], i_sym.valid};
  end

  always_ff @(posedge i_clk) begin
    tag_r[0] <= in_tag;
    for (int s = 1; s < STAGES - 1; s++) tag_r[s] <= tag_r[s-1];
  end

  // sd_trk holds its header from a first item until the next one, so the
  // header is still on i_hdr when the item leaves and is passed through
  // without a copy. o_hdr is valid only in the clock of a first item.
  assign o_hdr = dma_hdr_of(i_hdr);

  // ---------------------------------------------------------------------------
  // M1 TO M3: DIAGONAL PROJECTIONS
  // ---------------------------------------------------------------------------
  // s = (x + y) / sqrt(2), d = (x - y) / sqrt(2), everything with FRAC fraction bits
  sample_t m1_re_r;
  sample_t m1_im_r;
  pair_t m2_sum_r;
  pair_t m2_diff_r;

  always_ff @(posedge i_clk) begin
    m1_re_r <= i_sym.data.re;
    m1_im_r <= i_sym.data.im;
    m2_sum_r <= pair_t'(m1_re_r) + pair_t'(m1_im_r);
    m2_diff_r <= pair_t'(m1_re_r) - pair_t'(m1_im_r);
  end

  // x and y come back from the sum and difference instead of two more copies
  pair_t twice_x;
  pair_t twice_y;
  diag_prod_t diag_sum;
  diag_prod_t diag_diff;
  metric_t m3_x_r;
  metric_t m3_y_r;
  metric_t m3_s_r;
  metric_t m3_d_r;

  assign twice_x = m2_sum_r + m2_diff_r;
  assign twice_y = m2_sum_r - m2_diff_r;
  assign diag_sum = diag_prod_t'(m2_sum_r) * diag_prod_t'(DIAG_K);
  assign diag_diff = diag_prod_t'(m2_diff_r) * diag_prod_t'(DIAG_K);

  always_ff @(posedge i_clk) begin
    m3_x_r <= metric_t'($signed(twice_x[PAIR_W-1:1])) <<< FRAC;
    m3_y_r <= metric_t'($signed(twice_y[PAIR_W-1:1])) <<< FRAC;
    m3_s_r <= metric_t'(diag_sum >>> (DIAG_FRAC - FRAC));
    m3_d_r <= metric_t'(diag_diff >>> (DIAG_FRAC - FRAC));
  end

  // ---------------------------------------------------------------------------
  // M4, M5: MAX-LOG METRICS
  // ---------------------------------------------------------------------------
  // 8PSK: L0 = max A + min A with A = {x, s, y, -d}, L1 = max B + min B with
  // B = {x, s, -y, d}, L2 = max(|x|, |d|) - max(|s|, |y|).
  metric_t m4_hi_xs_r;
  metric_t m4_lo_xs_r;
  metric_t m4_hi_a_r;
  metric_t m4_lo_a_r;
  metric_t m4_hi_b_r;
  metric_t m4_lo_b_r;
  metric_t m4_edge_r;
  metric_t m4_diag_r;
  quad_t m4_sum_r;  // s + d
  quad_t m4_diff_r;  // s - d

  always_ff @(posedge i_clk) begin
    m4_hi_xs_r <= max_of(m3_x_r, m3_s_r);
    m4_lo_xs_r <= min_of(m3_x_r, m3_s_r);
    m4_hi_a_r <= max_of(m3_y_r, -m3_d_r);
    m4_lo_a_r <= min_of(m3_y_r, -m3_d_r);
    m4_hi_b_r <= max_of(-m3_y_r, m3_d_r);
    m4_lo_b_r <= min_of(-m3_y_r, m3_d_r);
    m4_edge_r <= max_of(abs_of(m3_x_r), abs_of(m3_d_r));
    m4_diag_r <= max_of(abs_of(m3_s_r), abs_of(m3_y_r));
    m4_sum_r <= quad_t'(m3_s_r) + quad_t'(m3_d_r);
    m4_diff_r <= quad_t'(m3_s_r) - quad_t'(m3_d_r);
  end

  // pi/2-BPSK takes 2s as (s + d) + (s - d), so L0 has one adder for every modulation
  lambda_t l0_a;
  lambda_t l0_b;
  lambda_t lambda[BITS_MAX];
  lambda_t m5_lambda_r[BITS_MAX];
  logic [MANT_W-1:0] m5_mant_r;

  always_comb begin
    l0_a = lambda_t'(m4_sum_r);
    l0_b = '0;
    lambda[1] = lambda_t'(m4_diff_r);
    lambda[2] = '0;
    case (mod_r[tag_r[3].carrier[LANE_CH_W-1:0]])
      MOD_BPSK: begin
        l0_b = lambda_t'(m4_diff_r);
        lambda[1] = '0;
      end
      MOD_8PSK: begin
        l0_a = lambda_t'(max_of(m4_hi_xs_r, m4_hi_a_r));
        l0_b = lambda_t'(min_of(m4_lo_xs_r, m4_lo_a_r));
        lambda[1] = lambda_t'(max_of(m4_hi_xs_r, m4_hi_b_r)) +
            lambda_t'(min_of(m4_lo_xs_r, m4_lo_b_r));
        lambda[2] = lambda_t'(m4_edge_r) - lambda_t'(m4_diag_r);
      end
      default: ;
    endcase
    lambda[0] = l0_a + l0_b;
  end

  always_ff @(posedge i_clk) begin
    m5_lambda_r <= lambda;
    m5_mant_r <= mant_r[tag_r[3].carrier[LANE_CH_W-1:0]];
  end

  // ---------------------------------------------------------------------------
  // M6, M7: SCALE, ROUND, SATURATE
  // ---------------------------------------------------------------------------
  product_t mant_factor;
  product_t lambda_mant[BITS_MAX];
  scaled_t m6_scaled_r[BITS_MAX];

  assign mant_factor = product_t'($signed({1'b0, m5_mant_r}));

  always_comb begin
    for (int b = 0; b < BITS_MAX; b++) lambda_mant[b] = product_t'(m5_lambda_r[b]) * mant_factor;
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BITS_MAX; b++) m6_scaled_r[b] <= scaled_t'(lambda_mant[b] >>> (FRAC - 1));
  end

  tag_t out_tag;
  logic [LANE_CH_W-1:0] out_channel;
  logic [1:0] count;
  logic [3*LLR_W-1:0] packed_llr;
  llr_item_t llr_r;
  burst_end_t end_r;

  assign out_tag = tag_r[5];
  assign out_channel = out_tag.carrier[LANE_CH_W-1:0];

  always_comb begin
    case (mod_r[out_channel])
      MOD_BPSK: count = 2'd1;
      MOD_8PSK: count = 2'd3;
      default:  count = 2'd2;
    endcase
    for (int b = 0; b < BITS_MAX; b++) begin
      packed_llr[b*LLR_W+:LLR_W] =
          finish(scale_down(m6_scaled_r[b], exponent_r[out_channel]), llr6_r[out_channel]);
    end
    if (out_tag.dropped) begin
      count = '0;
      packed_llr = '0;
    end else if (count == 2'd1) begin
      packed_llr[3*LLR_W-1:LLR_W] = '0;
    end else if (count == 2'd2) begin
      packed_llr[3*LLR_W-1:2*LLR_W] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_r.valid <= 1'b0;
      end_r.valid <= 1'b0;
    end else begin
      llr_r.valid <= valid_r[5];
      end_r.valid <= valid_r[5] && out_tag.last;
    end
  end

  always_ff @(posedge i_clk) begin
    llr_r.carrier <= out_tag.carrier;
    llr_r.first <= out_tag.first;
    llr_r.last <= out_tag.last;
    llr_r.dropped <= out_tag.dropped;
    llr_r.count <= count;
    llr_r.llr <= packed_llr;
    end_r.carrier <= out_tag.carrier;
  end

  assign o_llr = llr_r;
  assign o_end = end_r;

  logic unused;
  assign unused = ^{i_sym.index, valid_r[STAGES-1], twice_x[0], twice_y[0]};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [LANE_CHANNELS-1:0] open_r;
  logic [LANE_CHANNELS-1:0] out_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      out_open_r <= '0;
    end else begin
      if (i_sym.valid)
        open_r[in_channel] <= i_sym.first ? !i_sym.last : open_r[in_channel] && !i_sym.last;
      if (o_llr.valid) begin
        out_open_r[o_llr.carrier[LANE_CH_W-1:0]] <= o_llr.first ? !o_llr.last
            : out_open_r[o_llr.carrier[LANE_CH_W-1:0]] && !o_llr.last;
      end
    end
  end

  a_first_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym.valid && i_sym.first |-> !open_r[in_channel]);

  a_inside_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym.valid && !i_sym.first |-> open_r[in_channel]);

  a_dropped_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym.valid && i_sym.dropped |-> i_sym.last);

  a_header_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sym.valid && i_sym.first |-> i_hdr.carrier == i_sym.carrier);

  a_out_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr.valid |-> o_llr.first != out_open_r[o_llr.carrier[LANE_CH_W-1:0]]);

  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_llr.valid |-> (o_llr.dropped ? o_llr.count == 2'd0 && o_llr.last : o_llr.count != 2'd0));

  a_end_with_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end.valid == (o_llr.valid && o_llr.last) && (!o_end.valid || o_end.carrier == o_llr.carrier));

  // the settings of a carrier stay until its last item in flight has read them,
  // in M7 at the latest
  logic [LANE_CHANNELS-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < STAGES - 2; s++) begin
      if (valid_r[s]) in_flight[tag_r[s].carrier[LANE_CH_W-1:0]] = 1'b1;
    end
  end

  a_settings_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sym.valid && i_sym.first |-> !in_flight[in_channel]);

  // the header of a first item stays on i_hdr until the item leaves, so
  // first items come at least STAGES + 1 clocks apart
  logic first_in_flight;

  always_comb begin
    first_in_flight = o_llr.valid && o_llr.first;
    for (int s = 0; s < STAGES - 1; s++) begin
      if (valid_r[s] && tag_r[s].first) first_in_flight = 1'b1;
    end
  end

  a_first_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sym.valid && i_sym.first |-> !first_in_flight);

  a_header_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_in_flight |-> $stable(o_hdr));

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym.valid |-> ##(STAGES) o_llr.valid);
`endif

endmodule
