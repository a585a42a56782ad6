package det_tb_pkg;
  import sd_pkg::*;
  import sd_tb_math_pkg::*;

  localparam int F_SYM = FILL_SYMBOLS;
  localparam int M_SYM = WINDOW_MARGIN;
  localparam int POS_MOD = 1 << (SYM_W + 1);
  localparam real PI = 3.14159265358979323846;

  // Carrier scale of the detector word, counted in items from the cold opening
  localparam int SCALE_FIRST = 18;
  localparam int SCALE_ITEMS = 16;
  localparam int SCALE_READY = 36;
  localparam int SCALE_OFFSET = 6;

  typedef enum int {
    EXPECT_ANY,
    EXPECT_DETECT,
    EXPECT_MISS
  } expect_t;

  typedef enum int {
    STATS_NONE,
    STATS_PD,
    STATS_FA
  } stats_t;

  // Es/N0 steps of the curve run, and its lowered threshold for noise-only apertures
  localparam int CURVE_FIRST_DB = -6;
  localparam int CURVE_BINS = 9;
  localparam int CURVE_LOW_UW = 1;
  localparam int CURVE_LOW_THRESHOLD = 400;

  // Es/N0 steps of the strong-burst run, in dB
  localparam int STRONG_FIRST_DB = 20;
  localparam int STRONG_STEP_DB = 5;
  localparam int STRONG_BINS = 6;

  // One burst of a run. The first burst of a run opens cold, later ones warm.
  typedef struct {
    int uw_index;
    int aperture;
    int guard;  // symbols after the previous burst's end
    int payload;
    bit open_mid;  // flagged item is a mid sample (warm openings only)
    bit present;
    int offset;  // UW start in symbols from S = s0 + F + A
    int phase;  // 0: UW on the on-time samples, 1: on the mid samples
    real esn0_db;
    int bin;
    real amp;  // per rail, 0 selects it from esn0_db
    real freq;  // cycles per symbol
    real theta;
    expect_t outcome;
    stats_t stats;
    string tag;
    int echo_shift;  // leading copy of the burst, half symbols early
    real echo_gain;
    bit constant;  // noiseless constant samples instead of a burst
    int open_at;  // flagged item in half symbols from the run start, -1 for plan spacing
  } burst_spec_t;

  typedef struct {
    bit wait_outcome;
    mf_item_t item;
    burst_desc_t desc;
  } step_t;

  typedef struct {
    int pos_true;
    int open_sym;
    int bin;  // Es/N0 step of the curve run
    bit present;
    expect_t outcome;
    stats_t stats;
    int outcomes;
    string tag;
  } truth_t;

  typedef struct {
    bit detected;
    carrier_t carrier;
    seq_t seq;
    detection_t det;
    longint cycle;
    real metric_early;  // C and P of the model at any word length
    real metric_peak;
    real metric_late;
    real power;
  } det_event_t;

  function automatic int uw_len(uw_len_t length);
    return int'(uw_symbols(length));
  endfunction

  function automatic int urange(int lo, int hi);
    return lo + int'($urandom % unsigned'(hi - lo + 1));
  endfunction

  `include "det_model.sv"
  `include "det_env.sv"
endpackage
