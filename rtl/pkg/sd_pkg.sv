// Shared types, stream items and event formats of the burst demodulator.

// Channels per lane. The chip has 8; the reduced layouts of the lane units
// set 2, which keeps every unit's structure and shrinks its per-channel state.
`ifndef SD_LANE_CHANNELS
`define SD_LANE_CHANNELS 8
`endif

package sd_pkg;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_CARRIERS = 16;  // carrier c sits in channel c, 8 is unused
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned LANE_CHANNELS = `SD_LANE_CHANNELS;
  localparam int unsigned UNUSED_CARRIER = 8;

  localparam int unsigned ADC_W = 12;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned CARRIER_W = 4;
  localparam int unsigned LANE_CH_W = $clog2(LANE_CHANNELS);
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned SYM_W = 16;  // per-carrier symbol number after sd_mf
  localparam int unsigned TIME_W = 48;
  localparam int unsigned SF_W = 24;
  localparam int unsigned ENTRY_W = 10;
  localparam int unsigned PLAN_DEPTH = 1024;
  localparam int unsigned LEN_M1_W = 12;  // burst length minus one, 63..4095
  localparam int unsigned START_W = 20;
  localparam int unsigned APERTURE_W = 5;
  localparam int unsigned UW_IDX_W = 3;
  localparam int unsigned UW_ENTRIES = 8;
  localparam int unsigned UW_MAX_LEN = 64;
  localparam int unsigned SEG_LEN = 16;
  localparam int unsigned MAX_SEGS = 4;
  localparam int unsigned TICKET_QUEUE_DEPTH = 4;

  // Detector arithmetic
  localparam int unsigned DET_SAMPLE_W = 9;  // detector sample per rail, after the carrier's scale
  localparam int unsigned SEG_W = DET_SAMPLE_W + 5;  // segment sum S_j, signed per rail
  localparam int unsigned METRIC_W = 2 * DET_SAMPLE_W + 11;  // C = sum |S_j|^2
  localparam int unsigned POWER_W = 2 * DET_SAMPLE_W + 5;  // P = sum |r|^2 over L_uw samples
  localparam int unsigned THRESH_W = 16;  // T, unsigned 4.12

  // Time plan constants in clocks and symbols
  localparam int unsigned FILL_SYMBOLS = 20;  // F(d), equal for every d
  localparam int unsigned BANK_LEAD = 16384;  // bank decision ahead of a boundary
  localparam int unsigned WINDOW_MARGIN = 1;  // symbols either side of S-A..S+A
  localparam int unsigned SEARCH_SAMPLES = 4;
  localparam int unsigned TRK_LOOP_LATENCY = 14;  // readout spacing of one carrier
  localparam int unsigned PAYLOAD_MIN = 32;
  localparam int unsigned OPEN_LATE_W = 6;  // opening request delay, saturating

  // Fixed-point formats
  localparam int unsigned NCO_W = 32;  // cycles per channel sample, signed 0.32
  localparam int unsigned PERIOD_W = 32;  // clocks per symbol, unsigned 16.16
  localparam int unsigned SYM_INC_W = 24;  // half symbols per sd_mf input sample, unsigned 0.24
  localparam int unsigned WIN_TAN_W = 16;  // tan(m), unsigned 2.14
  localparam int unsigned LLR_W = 6;

  // AXI
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned RING_OFS_W = 24;  // byte offsets inside an LLR ring

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // ---------------------------------------------------------------------------
  // BASIC TYPES
  // ---------------------------------------------------------------------------
  typedef logic [CARRIER_W-1:0] carrier_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SYM_W-1:0] sym_num_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [ADC_W-1:0] adc_t;

  typedef struct packed {
    sample_t re;
    sample_t im;
  } cplx_t;

  typedef enum logic [1:0] {
    MOD_BPSK = 2'd0,  // pi/2-BPSK
    MOD_QPSK = 2'd1,
    MOD_8PSK = 2'd2,
    MOD_RSVD = 2'd3
  } mod_t;

  typedef enum logic [1:0] {
    ROLLOFF_20 = 2'd0,
    ROLLOFF_25 = 2'd1,
    ROLLOFF_35 = 2'd2,
    ROLLOFF_RSVD = 2'd3
  } rolloff_t;

  typedef enum logic [1:0] {
    UW_LEN_32 = 2'd0,
    UW_LEN_48 = 2'd1,
    UW_LEN_64 = 2'd2,
    UW_LEN_RSVD = 2'd3
  } uw_len_t;

  typedef enum logic [1:0] {
    STATUS_DETECTED = 2'd0,
    STATUS_MISSED = 2'd1,
    STATUS_DROPPED = 2'd2
  } status_t;

  typedef enum logic [2:0] {
    REASON_NONE = 3'd0,
    REASON_PLAN_CONFLICT = 3'd1,  // overlap or changed chain settings
    REASON_PAYLOAD_RULE = 3'd2,
    REASON_QUEUE_FULL = 3'd3,
    REASON_LLR_SPACE = 3'd4,
    REASON_LLR_OVERFLOW = 3'd5,
    REASON_RING_OVERFLOW = 3'd6,
    REASON_BUS_ERROR = 3'd7
  } reason_t;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  // Carrier settings, banked with the plan and captured at prefetch.
  typedef struct packed {
    logic enable;
    logic signed [NCO_W-1:0] nco_freq;
    logic [PERIOD_W-1:0] sym_period;
    logic [SYM_INC_W-1:0] sym_inc;
    rolloff_t rolloff;
    logic [3:0] tim_kp_shift;
    logic [3:0] tim_ki_shift;
    logic [3:0] car_kp_shift;
    logic [3:0] car_ki_shift;
    logic [WIN_TAN_W-1:0] win_tan;
    logic win_track;  // 1: tracking reference, 0: fixed reference
    logic llr6;  // 1: 6-bit LLRs, 0: 4-bit LLRs
  } carrier_cfg_t;

  typedef struct packed {
    logic [2*UW_MAX_LEN-1:0] symbols;  // symbol n in bits 2n+1:2n
    uw_len_t length;
    logic [THRESH_W-1:0] threshold;
  } uw_entry_t;

  typedef struct packed {
    logic [4:0] dc_shift;  // loop time constant of 2^s samples, s = 8..24
    logic dc_freeze;
    logic [4:0] power_log2;  // window of 2^k samples, k = 4..20
  } fe_cfg_t;

  // ---------------------------------------------------------------------------
  // PLAN
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [17:0] reserved;
    logic [APERTURE_W-1:0] aperture;
    logic [UW_IDX_W-1:0] uw_index;
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    logic [START_W-1:0] start;
    carrier_t carrier;
  } plan_entry_t;

  typedef struct packed {
    logic [10:0] count;
    logic [ENTRY_W-1:0] first;
  } segment_t;

  // Burst descriptor. It travels with the opening marker and with the
  // detection, so a burst finishes under the plan that opened it.
  typedef struct packed {
    seq_t seq;
    carrier_t carrier;
    logic [SF_W-1:0] superframe;
    logic [ENTRY_W-1:0] entry;
    logic bank;
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    logic [UW_IDX_W-1:0] uw_index;
    uw_len_t uw_length;
    logic [APERTURE_W-1:0] aperture;
    carrier_cfg_t cfg;
  } burst_desc_t;

  // Opening request from sd_btp to the lane's sd_tune.
  typedef struct packed {
    logic valid;
    logic cold;  // carrier was inactive: recursive state is initialized
    logic [OPEN_LATE_W-1:0] late;  // clocks from the opening instant to this request
    burst_desc_t desc;
  } open_req_t;

  // Ticket from sd_btp to the record sequencer.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    seq_t seq;
    logic [SF_W-1:0] superframe;
    logic [ENTRY_W-1:0] entry;
    logic bank;
    logic dropped;
    reason_t reason;
  } ticket_t;

  // ---------------------------------------------------------------------------
  // LANE STREAMS
  // ---------------------------------------------------------------------------
  // sd_chan to sd_tune, one item per clock per lane.
  typedef struct packed {
    logic valid;
    logic [LANE_CH_W-1:0] channel;
    cplx_t data;
  } chan_item_t;

  // sd_tune to sd_mf. The descriptor bus is valid with open.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    logic open;
    logic cold;
    cplx_t data;
  } tune_item_t;

  // sd_mf to sd_det and sd_est, two items per symbol.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    logic mid;  // 0: on-time sample, 1: mid-symbol sample
    sym_num_t sym;
    logic open;
    logic cold;
    logic seam;  // first sample after a timing correction
    seq_t ticket;  // valid with seam
    cplx_t data;
  } mf_item_t;

  // Timing correction from sd_est to sd_mf.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    seq_t ticket;
    logic signed [15:0] step;  // symbols, signed 1.15, |step| <= 0.5
    sym_num_t payload_end;  // symbol number of the burst's last symbol
  } tcorr_t;

  // Detection from sd_det to sd_est.
  typedef struct packed {
    logic valid;
    sym_num_t open_sym;  // s0, symbol number of the burst's opening marker
    sym_num_t peak_sym;  // symbol number of the last UW symbol at the peak
    logic peak_mid;
    logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_re;
    logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_im;
    logic [METRIC_W-1:0] metric_early;  // half a symbol before the peak
    logic [METRIC_W-1:0] metric_peak;
    logic [METRIC_W-1:0] metric_late;  // half a symbol after the peak
    logic [POWER_W-1:0] power;
    burst_desc_t desc;
  } detection_t;

  // Per-burst outcome. Misses come from sd_det, every other outcome of an
  // opened burst from sd_dma.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    seq_t seq;
    status_t status;
    reason_t reason;
  } outcome_t;

  // Event to sd_btp for the feed-until and active bookkeeping.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    seq_t seq;
    logic detected;  // 1: detection, 0: miss
  } det_note_t;

  // Descriptor fields read after sd_est
  typedef struct packed {
    seq_t seq;
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    uw_len_t uw_length;
    logic llr6;
  } hdr_desc_t;

  // Carrier loop and window settings of sd_trk
  typedef struct packed {
    logic [3:0] car_kp_shift;
    logic [3:0] car_ki_shift;
    logic [WIN_TAN_W-1:0] win_tan;
    logic win_track;
  } trk_cfg_t;

  // Per-burst estimates and scaling, sent with the first payload symbol.
  // Each unit passes on only the fields that the units after it read.
  typedef struct packed {
    carrier_t carrier;
    hdr_desc_t desc;
    trk_cfg_t trk;
    logic signed [15:0] freq;  // cycles per symbol, signed 0.16
    logic signed [15:0] phase;  // cycles at the first UW symbol, signed 0.16
    logic signed [15:0] phase_payload;  // cycles at the first payload symbol
    logic signed [15:0] timing;  // symbols, signed 1.15
    logic [15:0] amplitude;  // on-time sample magnitude, sample LSBs
    logic signed [15:0] snr_db;  // Es/N0 in dB, signed 8.8
    logic [15:0] metric;  // C / (2 P) at the peak, unsigned 8.8
    logic signed [15:0] start_offset;  // half symbols from the nominal UW start
    logic [15:0] llr_mant;  // LLR = Lambda * llr_mant * 2^-llr_exp, in output LSBs
    logic [4:0] llr_exp;
  } burst_hdr_t;

  // Header from sd_trk to sd_map
  typedef struct packed {
    carrier_t carrier;
    hdr_desc_t desc;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
    logic signed [15:0] timing;
    logic [15:0] amplitude;
    logic signed [15:0] snr_db;
    logic [15:0] metric;
    logic signed [15:0] start_offset;
    logic [15:0] llr_mant;
    logic [4:0] llr_exp;
  } map_hdr_t;

  // Header from sd_map to sd_dma
  typedef struct packed {
    hdr_desc_t desc;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
    logic signed [15:0] timing;
    logic [15:0] amplitude;
    logic signed [15:0] snr_db;
    logic [15:0] metric;
    logic signed [15:0] start_offset;
  } dma_hdr_t;

  // Payload symbols from sd_est to sd_trk and from sd_trk to sd_map.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    logic first;  // header bus valid
    logic last;
    logic dropped;  // last item of a burst dropped for ring overflow, no data
    logic [LEN_M1_W-1:0] index;  // symbol index from the UW start
    cplx_t data;
  } sym_item_t;

  // LLRs from sd_map to sd_dma.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    logic first;  // header bus valid
    logic last;
    logic dropped;  // burst dropped upstream, no LLRs
    logic [1:0] count;  // LLRs in this item, 1..3 (0 with dropped)
    logic [3*LLR_W-1:0] llr;  // first LLR in bits 5:0, 4-bit LLRs sign-extended
  } llr_item_t;

  // Burst end leaving sd_map, for sd_btp's active bits.
  typedef struct packed {
    logic valid;
    carrier_t carrier;
  } burst_end_t;

  // ---------------------------------------------------------------------------
  // RECORD
  // ---------------------------------------------------------------------------
  typedef struct packed {
    // word 3
    logic [15:0] reserved3;
    logic signed [15:0] start_offset;
    logic [15:0] metric;
    logic signed [15:0] snr_db;
    // word 2
    logic [15:0] amplitude;
    logic signed [15:0] timing;
    logic signed [15:0] phase;
    logic signed [15:0] freq;
    // word 1
    logic [15:0] llr_length;  // bytes
    logic [RING_OFS_W-1:0] ring_next;  // ring offset after this burst's allocation
    logic [RING_OFS_W-1:0] llr_offset;  // ring offset of the first LLR byte
    // word 0
    logic [SF_W-1:0] superframe;
    logic [ENTRY_W-1:0] entry;
    logic bank;
    logic llr6;
    mod_t modulation;
    logic id_valid;  // superframe, entry and bank are valid
    reason_t reason;
    status_t status;
    carrier_t carrier;
    seq_t seq;
  } record_t;

  // ---------------------------------------------------------------------------
  // REGISTER-SIDE BUS
  // ---------------------------------------------------------------------------
  // Word access from sd_regs into a RAM-backed window of another unit.
  typedef struct packed {
    logic req;
    logic write;
    logic [APB_ADDR_W-1:2] addr;
    logic [APB_DATA_W-1:0] wdata;
  } win_req_t;

  typedef struct packed {
    logic ack;
    logic err;
    logic [APB_DATA_W-1:0] rdata;
  } win_rsp_t;

  // Per-carrier DMA ring settings.
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;  // 8-byte aligned
    logic [RING_OFS_W-1:0] size;  // bytes, multiple of 8
    logic [RING_OFS_W-1:0] rd;  // software read offset
  } llr_ring_cfg_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;  // 32-byte aligned
    logic [15:0] size;  // records
    logic [15:0] rd;  // software read index
  } rec_ring_cfg_t;

  // Event pulses counted and signalled by sd_regs.
  typedef struct packed {
    logic rec_written;
    logic rec_ring_full;
    logic plan_switched;
    logic plan_error;
    logic dropped;
    logic bus_error;
    logic power_ready;
    logic late_correction;
    logic missed;
    logic detected;
  } irq_events_t;

  localparam int unsigned IRQ_W = $bits(irq_events_t);

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [2:0] decim_of(input logic [PERIOD_W-1:0] period);
    if (period < (32'd40 << 16)) return 3'd0;
    if (period < (32'd80 << 16)) return 3'd1;
    if (period < (32'd160 << 16)) return 3'd2;
    if (period < (32'd320 << 16)) return 3'd3;
    return 3'd4;
  endfunction

  function automatic logic [6:0] uw_symbols(input uw_len_t length);
    case (length)
      UW_LEN_32: return 7'd32;
      UW_LEN_48: return 7'd48;
      default: return 7'd64;
    endcase
  endfunction

  function automatic logic lane_of(input carrier_t carrier);
    return carrier[CARRIER_W-1];
  endfunction

  function automatic map_hdr_t map_hdr_of(input burst_hdr_t hdr);
    return '{
        carrier: hdr.carrier,
        desc: hdr.desc,
        freq: hdr.freq,
        phase: hdr.phase,
        timing: hdr.timing,
        amplitude: hdr.amplitude,
        snr_db: hdr.snr_db,
        metric: hdr.metric,
        start_offset: hdr.start_offset,
        llr_mant: hdr.llr_mant,
        llr_exp: hdr.llr_exp
    };
  endfunction

  function automatic dma_hdr_t dma_hdr_of(input map_hdr_t hdr);
    return '{
        desc: hdr.desc,
        freq: hdr.freq,
        phase: hdr.phase,
        timing: hdr.timing,
        amplitude: hdr.amplitude,
        snr_db: hdr.snr_db,
        metric: hdr.metric,
        start_offset: hdr.start_offset
    };
  endfunction

endpackage
