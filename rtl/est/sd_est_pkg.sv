// Local types of the burst estimator.

// 8-symbol blocks in the longest UW. The chip has 8 for its 64-symbol UWs.
// A reduced layout may set 4, which keeps every block stage and limits the
// UW to 32 symbols.
`ifndef SD_EST_UW_BLOCKS
`define SD_EST_UW_BLOCKS 8
`endif

package sd_est_pkg;
  import sd_pkg::*;

  localparam int unsigned RING_SYMBOLS = 256;  // per carrier
  localparam int unsigned RING_ADDR_W = LANE_CH_W + $clog2(RING_SYMBOLS / 2);
  localparam int unsigned DET_DEPTH = LANE_CHANNELS;  // one detection per carrier
  localparam int unsigned DET_PTR_W = $clog2(DET_DEPTH);
  localparam int unsigned ACC_W = 24;  // segment sums of z conj(u)
  localparam int unsigned POW_W = 40;  // sum of |z|^2 over the UW
  localparam int unsigned MU_W = 17;  // interpolator position, unsigned 1.15 (0 .. 1.0)
  localparam int unsigned GAP_W = 4;
  localparam int unsigned EST_SUBS = `SD_EST_UW_BLOCKS;  // UW sums over 8 symbols

  typedef logic signed [ACC_W-1:0] acc_t;

  // Both samples of one symbol, as stored in one macro word
  typedef struct packed {
    cplx_t mid;
    cplx_t on;
  } ring_sym_t;

  // Symbols n (first) and n + 1 (second) of one read
  typedef struct packed {
    ring_sym_t second;
    ring_sym_t first;
  } ring_pair_t;

  // Descriptor fields read by the readout or sent on in the header
  typedef struct packed {
    seq_t seq;
    carrier_t carrier;
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    uw_len_t uw_length;
    logic [SYM_INC_W-1:0] sym_inc;
    logic llr6;
    trk_cfg_t trk;
  } est_desc_t;

  // Queued detection
  typedef struct packed {
    sym_num_t peak_sym;
    logic peak_mid;
    logic [METRIC_W-1:0] metric_early;
    logic [METRIC_W-1:0] metric_peak;
    logic [METRIC_W-1:0] metric_late;
    logic [POWER_W-1:0] power;
    sym_num_t open_sym;
    logic [UW_IDX_W-1:0] uw_index;
    logic [APERTURE_W-1:0] aperture;
    est_desc_t desc;
  } det_entry_t;

  // Estimates with the descriptor fields of the readout and the header
  typedef struct packed {
    est_desc_t desc;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
    logic signed [15:0] phase_payload;
    logic signed [15:0] timing;
    logic [15:0] amplitude;
    logic signed [15:0] snr_db;
    logic [15:0] metric;
    logic signed [15:0] start_offset;
    logic [15:0] llr_mant;
    logic [4:0] llr_exp;
  } est_hdr_t;

  // Finished estimate, handed to the readout
  typedef struct packed {
    est_hdr_t hdr;
    sym_num_t first_sym;  // symbol number of the first payload symbol
    logic [6:0] uw_len;
    logic dropped;  // UW overwritten before it was read
    ring_sym_t hist;  // last UW symbol
  } est_result_t;

  function automatic burst_hdr_t burst_hdr_of(input est_hdr_t hdr);
    return '{
        carrier: hdr.desc.carrier,
        desc: '{
            seq: hdr.desc.seq,
            modulation: hdr.desc.modulation,
            length_m1: hdr.desc.length_m1,
            uw_length: hdr.desc.uw_length,
            llr6: hdr.desc.llr6
        },
        trk: hdr.desc.trk,
        freq: hdr.freq,
        phase: hdr.phase,
        phase_payload: hdr.phase_payload,
        timing: hdr.timing,
        amplitude: hdr.amplitude,
        snr_db: hdr.snr_db,
        metric: hdr.metric,
        start_offset: hdr.start_offset,
        llr_mant: hdr.llr_mant,
        llr_exp: hdr.llr_exp
    };
  endfunction

  // Interpolator position from the timing estimate
  function automatic logic [MU_W-1:0] mu_of(input logic signed [15:0] timing);
    logic signed [MU_W:0] twice;
    twice = MU_W'(signed'(timing)) <<< 1;
    if (timing < 0) begin
      twice = twice + (MU_W + 1)'(32768);
    end
    return twice[MU_W-1:0];
  endfunction

endpackage
