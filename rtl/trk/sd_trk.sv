// Derotator and decision-directed carrier loop with a phase window.
module sd_trk
  import sd_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  sym_item_t                      i_sym,
    input  burst_hdr_t                     i_hdr,
    input  logic       [LANE_CHANNELS-1:0] i_active,
    output sym_item_t                      o_sym,
    output map_hdr_t                       o_hdr
);

  localparam int unsigned PHASE_W = 32;  // cycles, 0.32
  localparam int unsigned IDX_W = sd_trk_sine_pkg::PHASE_BITS;
  localparam int unsigned TRIG_W = sd_trk_sine_pkg::SINE_W;  // signed 1.15
  localparam int unsigned TRIG_FRAC = 15;
  localparam int unsigned ROT_PROD_W = SAMPLE_W + TRIG_W;
  localparam int unsigned ROT_W = 18;  // derotated symbol, sample LSBs
  localparam int unsigned V_W = ROT_W + 1;  // symbol times conj(decision)
  localparam int unsigned W_PROD_W = V_W + TRIG_W;
  localparam int unsigned W_W = 21;  // window vector
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned ERR_PROD_W = V_W + GAIN_W + 1;
  localparam int unsigned ERR_ALIGN = 14;  // gain is 2^18 / (2 pi m), error in 2^-32 cycles
  localparam int unsigned ERR_WIDE_W = ERR_PROD_W + ERR_ALIGN;
  localparam int unsigned TAN_PROD_W = WIN_TAN_W + W_W + 1;
  localparam int unsigned TAN_FRAC = 14;
  localparam int unsigned SLICE_PROD_W = ROT_W + 17;
  localparam int unsigned LOOP_LATENCY = 12;  // arrival to the state the next symbol reads
  localparam int unsigned HDR_DEPTH = 2;  // headers between input and output
  localparam int unsigned HDR_PTR_W = $clog2(HDR_DEPTH);
  localparam int unsigned FIRST_GAP = 3;  // clocks between two first items, at least
  localparam int unsigned GEAR_END = 64;  // index from the UW start where the wide gains end
  localparam logic [SHIFT_W-1:0] GEAR_P = 5'd1;  // Kp raised to 2^-(kp - 1)
  localparam logic [SHIFT_W-1:0] GEAR_I = 5'd2;  // Ki raised to 2^-(ki - 2)

  localparam logic signed [PHASE_W-1:0] ERR_LIMIT = 32'sd1 <<< 30;  // a quarter cycle
  localparam logic [WIN_TAN_W-1:0] TAN_MAX_QPSK = 16'd16383;  // below tan(45 deg)
  localparam logic [WIN_TAN_W-1:0] TAN_MAX_8PSK = 16'd6786;  // below tan(22.5 deg), 6786.4 LSB
  localparam logic [16:0] TAN_SLICE = 17'd27146;  // tan(22.5 deg), unsigned 0.16

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [PHASE_W-1:0] freq_t;
  typedef logic [LANE_CH_W-1:0] channel_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic signed [TRIG_W-1:0] trig_t;
  typedef logic signed [ROT_PROD_W-1:0] rot_prod_t;
  typedef logic signed [ROT_W-1:0] rot_t;
  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [W_PROD_W-1:0] w_prod_t;
  typedef logic signed [W_W-1:0] w_t;
  typedef logic signed [ERR_PROD_W-1:0] err_prod_t;
  typedef logic signed [ERR_WIDE_W-1:0] err_wide_t;
  typedef logic signed [TAN_PROD_W-1:0] tan_prod_t;
  typedef logic [SLICE_PROD_W-1:0] slice_prod_t;

  typedef struct packed {
    carrier_t carrier;
    logic first;
    logic last;
    logic dropped;
    logic [LEN_M1_W-1:0] index;
    logic update;  // data symbol that advances the loop
    mod_t modulation;
    logic [HDR_PTR_W-1:0] hdr_slot;
  } tag_t;

  function automatic idx_t phase_index(input phase_t phase);
    return phase[PHASE_W-1-:IDX_W] + idx_t'(phase[PHASE_W-1-IDX_W]);
  endfunction

  function automatic freq_t saturate_error(input err_wide_t value);
    if (value > err_wide_t'(ERR_LIMIT)) return ERR_LIMIT;
    if (value < -err_wide_t'(ERR_LIMIT)) return -ERR_LIMIT;
    return freq_t'(value);
  endfunction

  function automatic logic [SHIFT_W-1:0] geared_shift(input logic [SHIFT_W-1:0] shift,
                                                      input logic [SHIFT_W-1:0] step);
    return (shift > step) ? shift - step : '0;
  endfunction

  function automatic sample_t saturate_sample(input rot_t value);
    if (value > rot_t'(32767)) return 16'sh7fff;
    if (value < rot_t'(-32768)) return -16'sh8000;
    return sample_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // PER-CARRIER STATE
  // ---------------------------------------------------------------------------
  phase_t theta_r[LANE_CHANNELS];  // tracked phase
  freq_t freq_r[LANE_CHANNELS];  // frequency integrator, cycles per symbol
  phase_t offset_r[LANE_CHANNELS];  // tracked phase minus window reference
  logic [LANE_CHANNELS-1:0] open_r;
  mod_t mod_r[LANE_CHANNELS];
  logic [LANE_CHANNELS-1:0] track_r;
  logic [WIN_TAN_W-1:0] tan_r[LANE_CHANNELS];
  logic [GAIN_W-1:0] gain_even_r[LANE_CHANNELS];
  logic [GAIN_W-1:0] gain_odd_r[LANE_CHANNELS];
  logic [SHIFT_W-1:0] shift_p_r[LANE_CHANNELS];
  logic [SHIFT_W-1:0] shift_i_r[LANE_CHANNELS];

  // ---------------------------------------------------------------------------
  // INPUT AND NCO READ
  // ---------------------------------------------------------------------------
  channel_t in_channel;
  logic in_take;
  logic in_start;
  mod_t in_mod;
  phase_t hdr_phase;
  freq_t hdr_freq;
  phase_t in_theta;
  idx_t in_quarter;
  logic [WIN_TAN_W-1:0] hdr_tan;

  assign in_channel = i_sym.carrier[LANE_CH_W-1:0];
  assign in_take = i_sym.valid && i_active[in_channel];
  assign in_start = in_take && i_sym.first;
  assign in_mod = i_sym.first ? i_hdr.desc.modulation : mod_r[in_channel];
  assign hdr_phase = {i_hdr.phase_payload, 16'b0};
  assign hdr_freq = {i_hdr.freq, 16'b0};
  assign in_theta = i_sym.first ? hdr_phase : theta_r[in_channel];

  // pi/2-BPSK symbol n is turned back by n quarter cycles with the carrier
  assign in_quarter = (in_mod == MOD_BPSK) ? {i_sym.index[1:0], {(IDX_W - 2) {1'b0}}} : '0;

  always_comb begin
    hdr_tan = i_hdr.trk.win_tan;
    case (i_hdr.desc.modulation)
      MOD_BPSK: ;
      MOD_8PSK: if (hdr_tan > TAN_MAX_8PSK) hdr_tan = TAN_MAX_8PSK;
      default:  if (hdr_tan > TAN_MAX_QPSK) hdr_tan = TAN_MAX_QPSK;
    endcase
  end

  // Slot of the next header, from the FIFO below
  logic [HDR_PTR_W-1:0] hdr_wr;

  // ---------------------------------------------------------------------------
  // S1: PHASE INDICES
  // ---------------------------------------------------------------------------
  logic s1_valid_r;
  tag_t s1_tag_r;
  cplx_t s1_data_r;
  idx_t s1_theta_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= in_take;
  end

  // S1 keeps its enable, because theta and the open flag of the carrier change
  // after its item has passed. The stages behind it load in every clock.
  always_ff @(posedge i_clk) begin
    if (in_take) begin
      s1_tag_r.carrier <= i_sym.carrier;
      s1_tag_r.first <= i_sym.first;
      s1_tag_r.last <= i_sym.last;
      s1_tag_r.dropped <= i_sym.dropped;
      s1_tag_r.index <= i_sym.index;
      s1_tag_r.update <= !i_sym.dropped && (i_sym.first || open_r[in_channel]);
      s1_tag_r.modulation <= in_mod;
      s1_tag_r.hdr_slot <= hdr_wr;
      s1_data_r <= i_sym.data;
      s1_theta_idx_r <= phase_index(in_theta) + in_quarter;
    end
  end

  // ---------------------------------------------------------------------------
  // S2: COSINE AND SINE
  // ---------------------------------------------------------------------------
  trig_t theta_cos;
  trig_t theta_sin;
  logic  s2_valid_r;
  tag_t  s2_tag_r;
  cplx_t s2_data_r;
  trig_t s2_cos_r;
  trig_t s2_sin_r;

  sd_trk_sincos u_theta_sincos (
      .i_phase(s1_theta_idx_r),
      .o_cos  (theta_cos),
      .o_sin  (theta_sin)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r  <= s1_tag_r;
    s2_data_r <= s1_data_r;
    s2_cos_r  <= theta_cos;
    s2_sin_r  <= theta_sin;
  end

  // ---------------------------------------------------------------------------
  // S3, S4: DEROTATION
  // ---------------------------------------------------------------------------
  // z * exp(-j theta) = (re c + im s) + j (im c - re s)
  logic s3_valid_r;
  tag_t s3_tag_r;
  rot_prod_t s3_re_cos_r;
  rot_prod_t s3_im_sin_r;
  rot_prod_t s3_im_cos_r;
  rot_prod_t s3_re_sin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r <= s2_tag_r;
    s3_re_cos_r <= s2_data_r.re * s2_cos_r;
    s3_im_sin_r <= s2_data_r.im * s2_sin_r;
    s3_im_cos_r <= s2_data_r.im * s2_cos_r;
    s3_re_sin_r <= s2_data_r.re * s2_sin_r;
  end

  // S4 keeps one extra LSB and S5 rounds it, so that each stage has a single
  // wide add. (x + 1) >> 1 of the half-LSB value equals the sum rounded at S4.
  typedef logic signed [ROT_W:0] half_t;

  logic signed [ROT_PROD_W:0] rot_re_sum;
  logic signed [ROT_PROD_W:0] rot_im_sum;
  logic s4_valid_r;
  tag_t s4_tag_r;
  half_t s4_re_half_r;
  half_t s4_im_half_r;
  rot_t s4_re;
  rot_t s4_im;

  assign rot_re_sum = s3_re_cos_r + s3_im_sin_r;
  assign rot_im_sum = s3_im_cos_r - s3_re_sin_r;
  assign s4_re = rot_t'((s4_re_half_r + half_t'(1)) >>> 1);
  assign s4_im = rot_t'((s4_im_half_r + half_t'(1)) >>> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s4_valid_r <= 1'b0;
    else s4_valid_r <= s3_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s4_tag_r <= s3_tag_r;
    s4_re_half_r <= half_t'(rot_re_sum >>> (TRIG_FRAC - 1));
    s4_im_half_r <= half_t'(rot_im_sum >>> (TRIG_FRAC - 1));
  end

  // ---------------------------------------------------------------------------
  // OUTPUT
  // ---------------------------------------------------------------------------
  // The header waits in a FIFO beside the pipeline, and the item carries its slot.
  logic hdr_push;
  logic hdr_pop;
  sym_item_t sym_r;

  assign hdr_push = in_start;
  assign hdr_pop  = s4_valid_r && s4_tag_r.first;

  sd_hdr_fifo #(
      .HDR_T    (map_hdr_t),
      .DEPTH    (HDR_DEPTH),
      .FIRST_GAP(FIRST_GAP)
  ) u_hdr_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (hdr_push),
      .i_hdr     (map_hdr_of(i_hdr)),
      .o_slot    (hdr_wr),
      .i_pop     (hdr_pop),
      .i_pop_slot(s4_tag_r.hdr_slot),
      .o_hdr     (o_hdr)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sym_r.valid <= 1'b0;
    else sym_r.valid <= s4_valid_r;
  end

  always_ff @(posedge i_clk) begin
    sym_r.carrier <= s4_tag_r.carrier;
    sym_r.first <= s4_tag_r.first;
    sym_r.last <= s4_tag_r.last;
    sym_r.dropped <= s4_tag_r.dropped;
    sym_r.index <= s4_tag_r.index;
    sym_r.data.re <= saturate_sample(s4_re);
    sym_r.data.im <= saturate_sample(s4_im);
  end

  assign o_sym = sym_r;

  // ---------------------------------------------------------------------------
  // S5: SLICER PRODUCTS
  // ---------------------------------------------------------------------------
  logic loop_in;
  logic [ROT_W-1:0] abs_re;
  logic [ROT_W-1:0] abs_im;
  logic s5_valid_r;
  channel_t s5_channel_r;
  mod_t s5_mod_r;
  rot_t s5_re_r;
  rot_t s5_im_r;
  logic [ROT_W-1:0] s5_abs_re_r;
  logic [ROT_W-1:0] s5_abs_im_r;
  slice_prod_t s5_tan_re_r;
  slice_prod_t s5_tan_im_r;
  logic s5_diag_neg_r;  // re + im < 0
  logic s5_gear_r;  // wide loop gains

  logic signed [ROT_W:0] diag_sum;
  logic gear;

  assign loop_in  = s4_valid_r && s4_tag_r.update;
  assign gear     = s4_tag_r.modulation == MOD_QPSK && s4_tag_r.index < LEN_M1_W'(GEAR_END);
  assign diag_sum = (ROT_W + 1)'(s4_re) + (ROT_W + 1)'(s4_im);
  assign abs_re   = s4_re[ROT_W-1] ? ROT_W'(-s4_re) : ROT_W'(s4_re);
  assign abs_im   = s4_im[ROT_W-1] ? ROT_W'(-s4_im) : ROT_W'(s4_im);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s5_valid_r <= 1'b0;
    else s5_valid_r <= loop_in;
  end

  always_ff @(posedge i_clk) begin
    s5_channel_r <= s4_tag_r.carrier[LANE_CH_W-1:0];
    s5_mod_r <= s4_tag_r.modulation;
    s5_re_r <= s4_re;
    s5_im_r <= s4_im;
    s5_abs_re_r <= abs_re;
    s5_abs_im_r <= abs_im;
    s5_tan_re_r <= abs_re * TAN_SLICE;
    s5_tan_im_r <= abs_im * TAN_SLICE;
    s5_diag_neg_r <= diag_sum[ROT_W];
    s5_gear_r <= gear;
  end

  // ---------------------------------------------------------------------------
  // S6: DECISION
  // ---------------------------------------------------------------------------
  // The decision is point k at angle k pi/4: odd k for QPSK, 1 or 5 for pi/2-BPSK.
  logic [2:0] diagonal;
  logic [2:0] decision;
  logic s6_valid_r;
  channel_t s6_channel_r;
  rot_t s6_re_r;
  rot_t s6_im_r;
  logic [2:0] s6_decision_r;
  logic s6_gear_r;
  idx_t s6_offset_idx_r;

  always_comb begin
    case ({
      s5_im_r[ROT_W-1], s5_re_r[ROT_W-1]
    })
      2'b00:   diagonal = 3'd1;
      2'b01:   diagonal = 3'd3;
      2'b11:   diagonal = 3'd5;
      default: diagonal = 3'd7;
    endcase
    case (s5_mod_r)
      MOD_BPSK: decision = s5_diag_neg_r ? 3'd5 : 3'd1;
      MOD_8PSK: begin
        if ({1'b0, s5_abs_im_r, 16'b0} <= s5_tan_re_r) begin
          decision = s5_re_r[ROT_W-1] ? 3'd4 : 3'd0;
        end else if ({1'b0, s5_abs_re_r, 16'b0} <= s5_tan_im_r) begin
          decision = s5_im_r[ROT_W-1] ? 3'd6 : 3'd2;
        end else begin
          decision = diagonal;
        end
      end
      default:  decision = diagonal;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s6_valid_r <= 1'b0;
    else s6_valid_r <= s5_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s6_channel_r  <= s5_channel_r;
    s6_re_r       <= s5_re_r;
    s6_im_r       <= s5_im_r;
    s6_decision_r <= decision;
    s6_gear_r     <= s5_gear_r;
  end

  // delta is read here rather than on arrival, which is safe because nothing
  // writes the carrier's delta while its symbol is in the loop. The index keeps
  // its enable, because the symbol's own update changes delta afterwards.
  always_ff @(posedge i_clk) begin
    if (s5_valid_r) s6_offset_idx_r <= phase_index(offset_r[s5_channel_r]);
  end

  // ---------------------------------------------------------------------------
  // S7: SYMBOL TIMES CONJ(DECISION), COS AND SIN OF DELTA
  // ---------------------------------------------------------------------------
  // Quarter turns are exact. An odd decision leaves a 45 degree turn, done as
  // (1 - j) here with its sqrt(2) gain taken out by the odd error gain.
  v_t turn_re;
  v_t turn_im;
  trig_t offset_cos;
  trig_t offset_sin;
  logic s7_valid_r;
  channel_t s7_channel_r;
  logic s7_odd_r;
  v_t s7_re_r;
  v_t s7_im_r;
  trig_t s7_offset_cos_r;
  trig_t s7_offset_sin_r;
  logic s7_gear_r;

  always_comb begin
    case (s6_decision_r[2:1])
      2'd0: begin
        turn_re = V_W'(s6_re_r);
        turn_im = V_W'(s6_im_r);
      end
      2'd1: begin
        turn_re = V_W'(s6_im_r);
        turn_im = -V_W'(s6_re_r);
      end
      2'd2: begin
        turn_re = -V_W'(s6_re_r);
        turn_im = -V_W'(s6_im_r);
      end
      default: begin
        turn_re = -V_W'(s6_im_r);
        turn_im = V_W'(s6_re_r);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s7_valid_r <= 1'b0;
    else s7_valid_r <= s6_valid_r;
  end

  sd_trk_sincos u_offset_sincos (
      .i_phase(s6_offset_idx_r),
      .o_cos  (offset_cos),
      .o_sin  (offset_sin)
  );

  always_ff @(posedge i_clk) begin
    s7_channel_r <= s6_channel_r;
    s7_odd_r <= s6_decision_r[0];
    s7_re_r <= s6_decision_r[0] ? turn_re + turn_im : turn_re;
    s7_im_r <= s6_decision_r[0] ? turn_im - turn_re : turn_im;
    s7_offset_cos_r <= offset_cos;
    s7_offset_sin_r <= offset_sin;
    s7_gear_r <= s6_gear_r;
  end

  // ---------------------------------------------------------------------------
  // S8: WINDOW ROTATION AND ERROR GAIN PRODUCTS
  // ---------------------------------------------------------------------------
  logic [GAIN_W-1:0] error_gain;
  logic s8_valid_r;
  channel_t s8_channel_r;
  w_prod_t s8_re_cos_r;
  w_prod_t s8_im_sin_r;
  w_prod_t s8_re_sin_r;
  w_prod_t s8_im_cos_r;
  err_prod_t s8_error_r;
  logic s8_gear_r;

  assign error_gain = s7_odd_r ? gain_odd_r[s7_channel_r] : gain_even_r[s7_channel_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s8_valid_r <= 1'b0;
    else s8_valid_r <= s7_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s8_channel_r <= s7_channel_r;
    s8_re_cos_r  <= s7_re_r * s7_offset_cos_r;
    s8_im_sin_r  <= s7_im_r * s7_offset_sin_r;
    s8_re_sin_r  <= s7_re_r * s7_offset_sin_r;
    s8_im_cos_r  <= s7_im_r * s7_offset_cos_r;
    s8_error_r   <= s7_im_r * $signed({1'b0, error_gain});
    s8_gear_r    <= s7_gear_r;
  end

  // ---------------------------------------------------------------------------
  // S9: WINDOW VECTOR AND SCALED ERRORS
  // ---------------------------------------------------------------------------
  // w = v * exp(j offset) turns the error to the window reference
  logic signed [W_PROD_W:0] w_re_sum;
  logic signed [W_PROD_W:0] w_im_sum;
  err_wide_t error_wide;
  logic [SHIFT_W-1:0] carrier_shift_p;
  logic [SHIFT_W-1:0] carrier_shift_i;
  logic [SHIFT_W-1:0] shift_p;
  logic [SHIFT_W-1:0] shift_i;
  logic s9_valid_r;
  channel_t s9_channel_r;
  w_t s9_w_re_r;
  w_t s9_w_im_r;
  freq_t s9_kp_error_r;
  freq_t s9_ki_error_r;

  assign w_re_sum = s8_re_cos_r - s8_im_sin_r;
  assign w_im_sum = s8_re_sin_r + s8_im_cos_r;
  assign error_wide = err_wide_t'(s8_error_r) <<< ERR_ALIGN;

  // Gear of the first QPSK symbols
  assign carrier_shift_p = shift_p_r[s8_channel_r];
  assign carrier_shift_i = shift_i_r[s8_channel_r];
  assign shift_p = s8_gear_r ? geared_shift(carrier_shift_p, GEAR_P) : carrier_shift_p;
  assign shift_i = s8_gear_r ? geared_shift(carrier_shift_i, GEAR_I) : carrier_shift_i;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s9_valid_r <= 1'b0;
    else s9_valid_r <= s8_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s9_channel_r <= s8_channel_r;
    s9_w_re_r <= w_t'(w_re_sum >>> TRIG_FRAC);
    s9_w_im_r <= w_t'(w_im_sum >>> TRIG_FRAC);
    s9_kp_error_r <= saturate_error(error_wide >>> shift_p);
    s9_ki_error_r <= saturate_error(error_wide >>> shift_i);
  end

  // ---------------------------------------------------------------------------
  // S10: WINDOW PRODUCT
  // ---------------------------------------------------------------------------
  logic s10_valid_r;
  channel_t s10_channel_r;
  tan_prod_t s10_tan_re_r;
  logic [W_W-1:0] s10_abs_im_r;
  freq_t s10_kp_error_r;
  freq_t s10_ki_error_r;
  freq_t s10_sum_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s10_valid_r <= 1'b0;
    else s10_valid_r <= s9_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s10_channel_r <= s9_channel_r;
    s10_tan_re_r <= $signed({1'b0, tan_r[s9_channel_r]}) * s9_w_re_r;
    s10_abs_im_r <= s9_w_im_r[W_W-1] ? W_W'(-s9_w_im_r) : W_W'(s9_w_im_r);
    s10_kp_error_r <= s9_kp_error_r;
    s10_ki_error_r <= s9_ki_error_r;
    s10_sum_error_r <= s9_kp_error_r + s9_ki_error_r;
  end

  // ---------------------------------------------------------------------------
  // S11: WINDOW TEST
  // ---------------------------------------------------------------------------
  // |Im w| <= tan(m) Re w
  // The phase step nu + Kp e + Ki e is formed here beside the compare, so the
  // state update is one add. nu of this carrier is final, because its
  // previous symbol updated it at least two clocks ago.
  logic in_window;
  freq_t step_accept;
  logic s11_valid_r;
  channel_t s11_channel_r;
  logic s11_accept_r;
  freq_t s11_kp_error_r;
  freq_t s11_ki_error_r;
  freq_t s11_step_r;

  assign in_window   = $signed({3'b0, s10_abs_im_r, {TAN_FRAC{1'b0}}}) <= s10_tan_re_r;
  assign step_accept = freq_r[s10_channel_r] + s10_sum_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s11_valid_r <= 1'b0;
    else s11_valid_r <= s10_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s11_channel_r  <= s10_channel_r;
    s11_accept_r   <= in_window;
    s11_kp_error_r <= in_window ? s10_kp_error_r : '0;
    s11_ki_error_r <= in_window ? s10_ki_error_r : '0;
  end

  // The step keeps its enable, because the update of its own symbol changes
  // nu one clock later.
  always_ff @(posedge i_clk) begin
    if (s10_valid_r) s11_step_r <= in_window ? step_accept : freq_r[s10_channel_r];
  end

  // ---------------------------------------------------------------------------
  // LOOP UPDATE
  // ---------------------------------------------------------------------------
  // nu' = nu + Ki e, theta' = theta + nu' + Kp e, offset' = offset + Kp e
  logic gain_valid;
  channel_t gain_channel;
  logic [GAIN_W-1:0] gain_even;
  logic [GAIN_W-1:0] gain_odd;
  logic [SHIFT_W-1:0] gain_shift_p;
  logic [SHIFT_W-1:0] gain_shift_i;

  sd_trk_gain u_gain (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (in_start),
      .i_channel  (in_channel),
      .i_amplitude(i_hdr.amplitude),
      .i_kp_shift (i_hdr.trk.car_kp_shift),
      .i_ki_shift (i_hdr.trk.car_ki_shift),
      .o_valid    (gain_valid),
      .o_channel  (gain_channel),
      .o_gain_even(gain_even),
      .o_gain_odd (gain_odd),
      .o_shift_p  (gain_shift_p),
      .o_shift_i  (gain_shift_i)
  );

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (in_start && in_channel == channel_t'(c)) begin
        theta_r[c] <= hdr_phase;
        freq_r[c] <= hdr_freq;
        offset_r[c] <= '0;
        mod_r[c] <= i_hdr.desc.modulation;
        track_r[c] <= i_hdr.trk.win_track;
        tan_r[c] <= hdr_tan;
      end else if (s11_valid_r && s11_channel_r == channel_t'(c)) begin
        theta_r[c]  <= theta_r[c] + phase_t'(s11_step_r);
        freq_r[c]   <= freq_r[c] + s11_ki_error_r;
        offset_r[c] <= track_r[c] ? '0 : offset_r[c] + phase_t'(s11_kp_error_r);
      end
      if (gain_valid && gain_channel == channel_t'(c)) begin
        gain_even_r[c] <= gain_even;
        gain_odd_r[c]  <= gain_odd;
        shift_p_r[c]   <= gain_shift_p;
        shift_i_r[c]   <= gain_shift_i;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else if (in_take) begin
      if (i_sym.first) open_r[in_channel] <= !i_sym.last;
      else if (i_sym.last) open_r[in_channel] <= 1'b0;
    end
  end

  logic unused;
  assign unused = ^{i_sym.carrier[CARRIER_W-1:LANE_CH_W], s11_accept_r};

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Items of a carrier still in the loop, from arrival to the state update
  logic [LANE_CHANNELS-1:0] in_loop;
  always_comb begin
    in_loop = '0;
    if (s1_valid_r && s1_tag_r.update) in_loop[s1_tag_r.carrier[LANE_CH_W-1:0]] = 1'b1;
    if (s2_valid_r && s2_tag_r.update) in_loop[s2_tag_r.carrier[LANE_CH_W-1:0]] = 1'b1;
    if (s3_valid_r && s3_tag_r.update) in_loop[s3_tag_r.carrier[LANE_CH_W-1:0]] = 1'b1;
    if (s4_valid_r && s4_tag_r.update) in_loop[s4_tag_r.carrier[LANE_CH_W-1:0]] = 1'b1;
    if (s5_valid_r) in_loop[s5_channel_r] = 1'b1;
    if (s6_valid_r) in_loop[s6_channel_r] = 1'b1;
    if (s7_valid_r) in_loop[s7_channel_r] = 1'b1;
    if (s8_valid_r) in_loop[s8_channel_r] = 1'b1;
    if (s9_valid_r) in_loop[s9_channel_r] = 1'b1;
    if (s10_valid_r) in_loop[s10_channel_r] = 1'b1;
    if (s11_valid_r) in_loop[s11_channel_r] = 1'b1;
  end

  // Window test redone at full width on the values the update used
  tan_prod_t check_tan_re;
  logic [W_W-1:0] check_abs_im;
  logic check_valid;
  always_ff @(posedge i_clk) begin
    if (s10_valid_r) begin
      check_tan_re <= s10_tan_re_r;
      check_abs_im <= s10_abs_im_r;
    end
    check_valid <= i_rst_n && s10_valid_r;
  end

  initial begin
    assert (LOOP_LATENCY <= TRK_LOOP_LATENCY);
  end

  a_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym.valid |-> i_active[in_channel]);

  a_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take |-> !in_loop[in_channel]);

  a_first_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take && i_sym.first |-> !open_r[in_channel]);

  a_inside_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_take && !i_sym.first |-> open_r[in_channel]);

  a_dropped_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sym.valid && i_sym.dropped |-> i_sym.last);

  a_header_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_start |-> i_hdr.carrier == i_sym.carrier);

  // Expected updates, LOOP_LATENCY - 1 clocks after arrival
  logic [LOOP_LATENCY-2:0] expect_valid;
  channel_t expect_channel[LOOP_LATENCY-1];
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) expect_valid <= '0;
    else
      expect_valid <= {
        expect_valid[LOOP_LATENCY-3:0],
        in_take && !i_sym.dropped && (i_sym.first || open_r[in_channel])
      };
    expect_channel[0] <= in_channel;
    for (int s = 1; s < LOOP_LATENCY - 1; s++) expect_channel[s] <= expect_channel[s-1];
  end

  // delta read for S6 equals delta on arrival
  idx_t check_offset_idx[5];
  always_ff @(posedge i_clk) begin
    check_offset_idx[0] <= phase_index(i_sym.first ? '0 : offset_r[in_channel]);
    for (int s = 1; s < 5; s++) check_offset_idx[s] <= check_offset_idx[s-1];
  end

  a_offset_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_valid_r |-> phase_index(offset_r[s5_channel_r]) == check_offset_idx[4]);

  a_loop_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    expect_valid[LOOP_LATENCY-2] |-> s11_valid_r && s11_channel_r == expect_channel[LOOP_LATENCY-2]);

  a_no_late_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s11_valid_r |-> expect_valid[LOOP_LATENCY-2]);

  a_update_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_valid && s11_accept_r |-> $signed(
      {1'b0, check_abs_im}
  ) * (2 ** TAN_FRAC) <= check_tan_re);

  a_reject_holds_loop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s11_valid_r && !s11_accept_r
    |-> s11_kp_error_r == '0 && s11_ki_error_r == '0 && s11_step_r == freq_r[s11_channel_r]);

  logic window_clamped;
  always_comb begin
    case (mod_r[s10_channel_r])
      MOD_BPSK: window_clamped = 1'b1;
      MOD_8PSK: window_clamped = tan_r[s10_channel_r] <= TAN_MAX_8PSK;
      default:  window_clamped = tan_r[s10_channel_r] <= TAN_MAX_QPSK;
    endcase
  end

  a_window_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s10_valid_r |-> window_clamped);

  // Gear of each symbol, from its arrival
  logic [7:0] check_gear;
  always_ff @(posedge i_clk) begin
    check_gear <= {check_gear[6:0], in_mod == MOD_QPSK && i_sym.index < LEN_M1_W'(GEAR_END)};
  end

  a_gear_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s8_valid_r |-> s8_gear_r == check_gear[7]);

  a_gear_qpsk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s8_valid_r && s8_gear_r |-> mod_r[s8_channel_r] == MOD_QPSK);

  // The geared shift is the carrier's shift less the step, floored at 0
  a_gear_shift_p :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s8_valid_r |-> !s8_gear_r && shift_p == carrier_shift_p
                || s8_gear_r && carrier_shift_p >= GEAR_P && shift_p + GEAR_P == carrier_shift_p
                || s8_gear_r && carrier_shift_p < GEAR_P && shift_p == '0);

  a_gear_shift_i :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s8_valid_r |-> !s8_gear_r && shift_i == carrier_shift_i
                || s8_gear_r && carrier_shift_i >= GEAR_I && shift_i + GEAR_I == carrier_shift_i
                || s8_gear_r && carrier_shift_i < GEAR_I && shift_i == '0);

  a_output_dropped_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sym.valid && o_sym.dropped |-> o_sym.last);
`endif

endmodule
