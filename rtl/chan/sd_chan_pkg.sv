// Channelizer widths, fixed-point formats and the item tag.

// Taps per prototype branch, 12 on the chip. A reduced layout sets fewer and
// takes the central taps of the generated prototype.
`ifndef SD_CHAN_BRANCH_TAPS
`define SD_CHAN_BRANCH_TAPS 12
`endif

package sd_chan_pkg;

  import sd_pkg::*;
  import sd_chan_coeffs_pkg::*;

  // STRUCTURE
  // Each lane carries one channel per frame phase, so the FFT has twice as
  // many points as a lane has channels.
  localparam int unsigned DECIMATION = LANE_CHANNELS;  // items per frame
  localparam int unsigned BRANCHES = 2 * DECIMATION;
  localparam int unsigned BRANCH_TAPS = `SD_CHAN_BRANCH_TAPS;
  localparam int unsigned PROTOTYPE_TAPS = BRANCHES * BRANCH_TAPS;
  localparam int unsigned PROTOTYPE_START = (TAPS - PROTOTYPE_TAPS) / 2;  // 0 at the chip's size
  localparam int unsigned CHAIN_TAPS = PROTOTYPE_TAPS / DECIMATION;  // 24 taps read per item
  localparam int unsigned PHASE_W = $clog2(DECIMATION);
  localparam int unsigned FILL_FRAMES = CHAIN_TAPS;  // frame 24 is the first one fully written
  localparam int unsigned FFT_STAGES = PHASE_W + 1;
  localparam int unsigned TWIDDLES = $size(TWIDDLE_RE);
  localparam int unsigned TWIDDLE_INDEX_W = $clog2(TWIDDLES);
  localparam int unsigned TWIDDLE_STRIDE = TWIDDLES / DECIMATION;  // table index per phase, stage 1
  localparam int unsigned VALID_COPIES = 4;  // FFT valid copies, one per rail and path

  // FORMATS
  localparam int unsigned PRODUCT_W = SAMPLE_W + COEF_W;
  localparam int unsigned BRANCH_FRAC = 4;  // fraction bits kept through the FFT
  localparam int unsigned BRANCH_SHIFT = COEF_FRAC - BRANCH_FRAC;
  localparam int unsigned BRANCH_W = 18;

  // The adder trees add modulo 2^BRANCH_SUM_W, with no bit above the branch
  // output. The generator bounds every branch gain, so the exact sum fits and
  // the wrapped sum has the same bits.
  localparam int unsigned BRANCH_SUM_W = BRANCH_SHIFT + BRANCH_W;
  localparam int unsigned FFT_OUT_W = BRANCH_W + FFT_STAGES;  // one bit of growth per radix-2 stage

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
