// Internal formats and items of the matched filter and timing loop.

// Matched-filter taps, odd. The chip has 33; a reduced layout keeps fewer,
// taken from the centre of the generated table.
`ifndef SD_MF_TAPS
`define SD_MF_TAPS 33
`endif

package sd_mf_pkg;
  import sd_pkg::*;

  // ---------------------------------------------------------------------------
  // SIZES AND FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned TAPS = `SD_MF_TAPS;
  localparam int unsigned HALF_TAPS = (TAPS + 1) / 2;
  localparam int unsigned COEF_SKIP = sd_mf_coeffs_pkg::HALF_TAPS - HALF_TAPS;  // outer taps left out
  localparam int unsigned LINE_DEPTH = TAPS - 1;  // stored taps, the newest comes from the input
  localparam int unsigned COEF_W = sd_mf_coeffs_pkg::COEF_W;
  localparam int unsigned SEL_W = 7;  // roll-off and samples-per-symbol bin
  localparam int unsigned BIN_W = 5;

  localparam int unsigned MF_FRAC = 2;  // guard bits of the filter output
  localparam int unsigned MF_W = SAMPLE_W + MF_FRAC;  // signed 16.2
  localparam int unsigned FARROW_TAPS = 4;

  localparam int unsigned FIR_LATENCY = 7;  // input register to filter output
  localparam int unsigned FARROW_LATENCY = 8;

  localparam int unsigned POS_FRAC = SYM_INC_W;  // NCO, half symbols
  localparam int unsigned POS_W = POS_FRAC + 2;  // unsigned 2.24
  localparam int unsigned PHASE_W = POS_FRAC + 4;  // signed 3.24 working sums
  localparam int unsigned RECIP_FRAC = 22;
  localparam int unsigned RECIP_W = RECIP_FRAC + 2;  // 1 / sym_inc, unsigned 2.22
  localparam int unsigned FRAC_W = 16;  // interpolation offset, unsigned 0.16

  localparam int unsigned TED_W = 34;  // Gardner error in output LSB squared
  localparam int unsigned INTEG_W = 32;
  localparam int unsigned V_SHIFT = 4;  // loop output LSB is 2^-28 half symbols per sample
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned SYM_LOW_W = 4;  // symbol number bits that travel with a strobe

  localparam int unsigned LEVEL_LOG2 = 5;  // on-time samples in the level measurement
  localparam int unsigned LEVEL_EXP_W = 5;
  localparam int unsigned LEVEL_MANT_W = 4;
  localparam int unsigned NORM_W = 8;  // 2^7 / mantissa, unsigned

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  typedef logic [LANE_CH_W-1:0] lane_ch_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic [SEL_W-1:0] coef_sel_t;
  typedef logic signed [MF_W-1:0] mf_sample_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic signed [PHASE_W-1:0] phase_t;
  typedef logic [RECIP_W-1:0] recip_t;
  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic [3:0] shift_t;

  typedef struct packed {
    mf_sample_t re;
    mf_sample_t im;
  } mf_cplx_t;

  typedef enum logic [2:0] {
    LOOP_HOLD  = 3'd0,  // nominal rate, no updates
    LOOP_PEND  = 3'd1,  // correction waits for the next on-time strobe
    LOOP_DUE   = 3'd2,  // step applied, seam strobe still to come
    LOOP_LEVEL = 3'd3,  // burst level measured, no updates
    LOOP_TRACK = 3'd4
  } loop_state_t;

  // What an on-time item does in the loop filter
  typedef enum logic [2:0] {
    TED_NONE       = 3'd0,
    TED_LEVEL      = 3'd1,  // |y|^2 added to the level sum
    TED_LEVEL_LAST = 3'd2,  // last one, the sum becomes the normalizer
    TED_UPDATE     = 3'd3,
    TED_FIRST      = 3'd4   // first update, the integrator starts from zero
  } ted_kind_t;

  typedef enum logic [1:0] {
    MARK_IDLE = 2'd0,
    MARK_NEXT = 2'd1,  // flagged filter output just passed
    MARK_WAIT = 2'd2   // flag goes on the next strobe
  } mark_state_t;

  // Filter output towards the timing loop
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    logic flag;  // centre tap holds the opening sample
    logic cold;
    mf_cplx_t data;
  } fir_item_t;

  // The full symbol number and the ticket are read from the carrier's state
  // when the item leaves.
  typedef struct packed {
    carrier_t carrier;
    logic mid;
    logic [SYM_LOW_W-1:0] sym_low;
    logic open;
    logic cold;
    logic seam;
    ted_kind_t kind;
    epoch_t epoch;
  } strobe_meta_t;

  // Interpolation request, taps newest first (y[n], y[n-1], y[n-2], y[n-3])
  typedef struct packed {
    logic valid;
    strobe_meta_t meta;
    mf_cplx_t [FARROW_TAPS-1:0] taps;
    frac_t frac;  // instant lies frac samples before y[n-1]
  } strobe_t;

  // Output item fed back to the Gardner detector
  typedef struct packed {
    logic valid;
    lane_ch_t ch;
    logic mid;
    ted_kind_t kind;
    epoch_t epoch;
    cplx_t data;
  } done_item_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // 16-bit modulo compare: a lies after b
  function automatic logic sym_after(input sym_num_t a, input sym_num_t b);
    return $signed(a - b) > 0;
  endfunction

  // Roll-off and bin from the top bits of sym_inc, the reserved roll-off reads as 0.35
  localparam int unsigned BIN_SHIFT = sd_mf_coeffs_pkg::BIN_SHIFT;
  localparam int unsigned RATE_TOP_W = SYM_INC_W - BIN_SHIFT;

  function automatic coef_sel_t coef_select(input rolloff_t rolloff,
                                            input logic [RATE_TOP_W-1:0] rate_top);
    localparam logic [RATE_TOP_W-1:0] FIRST = RATE_TOP_W'(sd_mf_coeffs_pkg::BIN_FIRST);
    localparam logic [RATE_TOP_W-1:0] LAST = FIRST + RATE_TOP_W'(sd_mf_coeffs_pkg::NUM_BINS - 1);
    logic [BIN_W-1:0] bin;
    logic [1:0] roll;
    if (rate_top < FIRST) bin = '0;
    else if (rate_top > LAST) bin = BIN_W'(LAST - FIRST);
    else bin = BIN_W'(rate_top - FIRST);
    roll = (rolloff == ROLLOFF_RSVD) ? 2'(ROLLOFF_35) : rolloff;
    return {roll, bin};
  endfunction

  // 1 / sym_inc is the symbol period over 16 * 2^d clocks, because the
  // settings of a carrier are consistent (within 2^-20 of the increment)
  function automatic recip_t recip_of(input logic [PERIOD_W-1:0] period);
    logic [PERIOD_W+1:0] scaled;
    scaled = {period, 2'b00} >> decim_of(period);
    return (scaled[PERIOD_W+1:RECIP_W] != '0) ? '1 : RECIP_W'(scaled);
  endfunction

  // 2^7 / m for the level mantissa m = 1.i (four fraction bits), at the centre of each step
  function automatic logic [NORM_W-1:0] norm_recip(input logic [LEVEL_MANT_W-1:0] mant);
    case (mant)
      4'd0: return 8'd124;
      4'd1: return 8'd117;
      4'd2: return 8'd111;
      4'd3: return 8'd105;
      4'd4: return 8'd100;
      4'd5: return 8'd95;
      4'd6: return 8'd91;
      4'd7: return 8'd87;
      4'd8: return 8'd84;
      4'd9: return 8'd80;
      4'd10: return 8'd77;
      4'd11: return 8'd74;
      4'd12: return 8'd72;
      4'd13: return 8'd69;
      4'd14: return 8'd67;
      default: return 8'd65;
    endcase
  endfunction

endpackage
