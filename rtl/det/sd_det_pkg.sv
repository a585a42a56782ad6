// Pipeline records and window arithmetic of the unique-word detector.

// History depth in 16-symbol segments, which is the longest unique word. The
// chip has 4; the reduced layout sets 2 and keeps 32-symbol words only.
`ifndef SD_DET_SEGMENTS
`define SD_DET_SEGMENTS 4
`endif

package sd_det_pkg;
  import sd_pkg::*;

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned POSITION_W = SYM_W + 1;  // half-symbol position {sym, mid}
  localparam int unsigned BOUND_W = 8;  // window bounds in half symbols from 2*s0
  localparam int unsigned S0_W = BOUND_W + 1;  // low bits of s0 kept in a slot
  localparam int unsigned OFFSET_W = S0_W + 1;  // half symbols from 2*s0, modulo the low bits
  localparam int unsigned PHASES = 2;
  localparam int unsigned DET_SEGMENTS = `SD_DET_SEGMENTS;
  localparam int unsigned DET_DEPTH = DET_SEGMENTS * SEG_LEN;  // history samples per phase
  localparam int unsigned LENGTHS = DET_SEGMENTS - 1;  // power sums, one per UW length held
  localparam int unsigned GROUP_LEN = 8;  // history samples per enable copy
  localparam int unsigned GROUPS = DET_DEPTH / GROUP_LEN;
  localparam int unsigned ENABLE_COPIES = 4;  // copies of each stage's compute enable
  localparam int unsigned TERM_W = DET_SAMPLE_W + 1;  // r * conj(u) per rail
  localparam int unsigned PAIR_W = TERM_W + 1;
  localparam int unsigned OCTET_W = PAIR_W + 2;
  localparam int unsigned SQUARE_W = 2 * DET_SAMPLE_W - 2;  // r_re^2 with symmetric saturation
  localparam int unsigned MAG_W = SQUARE_W + 1;  // |r|^2
  localparam int unsigned SEG_SQUARE_W = 2 * SEG_W - 2;  // S_re^2
  localparam int unsigned SEG_MAG_W = SEG_SQUARE_W + 1;
  localparam int unsigned TN_W = THRESH_W + 2;  // T times segment count
  localparam int unsigned THRESH_PROD_W = TN_W + POWER_W;
  localparam int unsigned CROSS_W = METRIC_W + POWER_W;
  localparam int unsigned SEARCH_COUNT_W = 3;
  localparam int unsigned THRESH_FRAC = 8;  // 4.12 threshold times L/16 segments

  // Carrier scale
  localparam int unsigned SCALE_W = 4;  // right shift from the 16-bit sample to the detector word
  localparam int unsigned LEVEL_W = SAMPLE_W + 5;  // sum of |re| + |im| over the measured items
  localparam int unsigned ITEM_COUNT_W = 6;
  localparam int unsigned SCALE_FIRST = 18;  // first measured item after a cold opening
  localparam int unsigned SCALE_ITEMS = 16;
  localparam int unsigned SCALE_READY = 36;  // first item taken at the new scale
  localparam int unsigned SCALE_OFFSET = 6;  // puts the noise rms at 2.5 to 5 LSB
  localparam int signed DET_SAMPLE_MAX = 2 ** (DET_SAMPLE_W - 1) - 1;

  typedef logic signed [DET_SAMPLE_W-1:0] det_sample_t;

  typedef struct packed {
    det_sample_t re;
    det_sample_t im;
  } det_cplx_t;

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  // Control fields of an item, carried through every stage.
  typedef struct packed {
    logic [LANE_CH_W-1:0] channel;
    logic mid;
    sym_num_t sym;
    logic cold;
    logic compute;  // inside the correlation range of a queued burst
    logic [UW_IDX_W-1:0] uw_index;
    uw_len_t length;
  } det_ctrl_t;

  // A queued burst. The window fields are read for every item, the others
  // only by the outcome.
  typedef struct packed {
    logic [S0_W-1:0] s0;
    logic [APERTURE_W-1:0] aperture;
    logic [UW_IDX_W-1:0] uw_index;
    uw_len_t uw_length;
    seq_t seq;
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    logic [3:0] car_kp_shift;
    logic [3:0] car_ki_shift;
    logic [WIN_TAN_W-1:0] win_tan;
    logic win_track;
    logic llr6;
  } det_slot_t;

  // Per-carrier fields that every burst of a warm chain shares: the upper
  // carrier bits and a chain setting that sd_est reads.
  localparam int unsigned CARRIER_HIGH_W = CARRIER_W - LANE_CH_W;

  typedef struct packed {
    logic [CARRIER_HIGH_W-1:0] carrier_high;
    logic [SYM_INC_W-1:0] sym_inc;
  } det_chain_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] segments_of(input uw_len_t length);
    case (length)
      UW_LEN_32: return 3'd2;
      UW_LEN_48: return 3'd3;
      default:   return 3'd4;
    endcase
  endfunction

  function automatic logic [1:0] length_slot(input uw_len_t length);
    case (length)
      UW_LEN_32: return 2'd0;
      UW_LEN_48: return 2'd1;
      default:   return 2'd2;
    endcase
  endfunction

  // A word longer than the history is correlated over its newest symbols and
  // counted as the longest word that the history holds. The result is a
  // constant in a 32-symbol build, so the unused segments fold away.
  function automatic uw_len_t held_length(input uw_len_t length);
    if (DET_SEGMENTS == 2) return UW_LEN_32;
    if (DET_SEGMENTS == 3 && length != UW_LEN_32) return UW_LEN_48;
    return length;
  endfunction

  function automatic logic [LANE_CHANNELS-1:0] onehot_of(input logic valid,
                                                         input logic [LANE_CH_W-1:0] channel);
    logic [LANE_CHANNELS-1:0] value;
    value = '0;
    value[channel] = valid;
    return value;
  endfunction

  // First armed position 2*(F + L - 1 - M)
  function automatic logic [BOUND_W-1:0] window_first(input uw_len_t length);
    return BOUND_W'(2 * (FILL_SYMBOLS - 1 - WINDOW_MARGIN)) + {uw_symbols(length), 1'b0};
  endfunction

  // Last armed position 2*(F + 2A + L - 1 + M) + 1
  function automatic logic [BOUND_W-1:0] window_last(input uw_len_t length,
                                                     input logic [APERTURE_W-1:0] aperture);
    return BOUND_W'(2 * (FILL_SYMBOLS - 1 + WINDOW_MARGIN) + 1) + {uw_symbols(length), 1'b0} +
        BOUND_W'({aperture, 2'b00});
  endfunction

endpackage
