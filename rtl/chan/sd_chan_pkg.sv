// Channelizer widths, fixed-point formats and the item tag.
package sd_chan_pkg;

  import sd_pkg::*;
  import sd_chan_coeffs_pkg::*;

  // STRUCTURE
  localparam int unsigned DECIMATION = 8;  // items per frame
  localparam int unsigned CHAIN_TAPS = TAPS / DECIMATION;  // 24 taps read per item
  localparam int unsigned PHASE_W = $clog2(DECIMATION);
  localparam int unsigned FILL_FRAMES = TAPS / DECIMATION;  // frame 24 is the first one fully written
  localparam int unsigned VALID_COPIES = 4;  // FFT valid copies, one per rail and path

  // FORMATS
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int unsigned BRANCH_SUM_W = PRODUCT_W + 4;
  localparam int unsigned BRANCH_FRAC = 4;  // fraction bits kept through the FFT
  localparam int unsigned BRANCH_SHIFT = COEF_FRAC - BRANCH_FRAC;
  localparam int unsigned BRANCH_W = 18;
  localparam int unsigned FFT_OUT_W = BRANCH_W + 4;  // one bit of growth per radix-2 stage

  // Tag travelling with every item. The phase is the item's position in its
  // frame, ok marks frames whose taps were all written after reset, and swap
  // exchanges the branch pair ahead of the first butterfly.
  typedef struct packed {
    logic [PHASE_W-1:0] phase;
    logic ok;
    logic swap;
  } tag_t;

  typedef struct packed {
    logic signed [BRANCH_W-1:0] re;
    logic signed [BRANCH_W-1:0] im;
  } branch_t;

  typedef logic signed [COEF_W-1:0] coef_t;

  typedef enum logic [1:0] {
    TWIDDLE_NONE,
    TWIDDLE_MINUS_J,  // (-j)^phase, folded into the butterfly
    TWIDDLE_TABLE
  } twiddle_e;

endpackage
