// Internal formats and block timing of the carrier tuner.
package sd_tune_pkg;

  import sd_pkg::*;

  // ---------------------------------------------------------------------------
  // SIZES AND FORMATS
  // ---------------------------------------------------------------------------
  localparam int unsigned BLOCK = 8;  // channel samples per block
  localparam int unsigned BLOCK_W = 3;
  localparam int unsigned STAGES = 4;
  localparam int unsigned DECIM_W = 3;
  localparam int unsigned HB_W = 18;  // internal rail, signed, 1/2 input LSB
  localparam int unsigned ODD_TAPS = 8;  // odd-phase line O[0..7]
  localparam int unsigned EVEN_TAPS = 4;  // even-phase line E[0..3]
  localparam int unsigned STATE_ENTRIES = 12;  // O[0..6], E[0..3], parity
  localparam int unsigned STATE_ADDR_W = LANE_CH_W + BLOCK_W;
  localparam int unsigned SEQ_TAG_W = 8;  // block count of a carrier, for order checks
  localparam int unsigned OUT_FIFO_DEPTH = 8;
  localparam int unsigned READY_DEPTH = 16;

  // Opening instant to marked sample. A channel sample of slot s reaches the
  // tuner 121.5 + s clocks after its signal instant (prototype group delay
  // 95.5, sd_fe and sd_chan pipeline 26), and the request comes in the clock
  // of the truncated opening time, so the mark waits 122 + s clocks plus a
  // per-rate offset. The offset centres the error of the halfband cascade,
  // which moves the mark of a cold opening back by 0, 0, 2, 2 and 10 channel
  // samples at d = 0 to 4.
  localparam int unsigned MARK_WAIT_W = 8;
  localparam int unsigned CHAN_DELAY = 122;
  localparam int MARK_OFFSET[5] = '{-4, -4, 12, 12, 76};

  typedef int unsigned chan_slot_t[LANE_CHANNELS];

  // Dispatch slot of a channel, its number bit-reversed (0, 4, 2, 6, 1, 5, 3, 7)
  function automatic chan_slot_t chan_slots();
    chan_slot_t slots;
    for (int channel = 0; channel < LANE_CHANNELS; channel++) begin
      slots[channel] = 0;
      for (int b = 0; b < LANE_CH_W; b++) begin
        slots[channel] |= ((channel >> b) & 1) << (LANE_CH_W - 1 - b);
      end
    end
    return slots;
  endfunction

  localparam chan_slot_t CHAN_SLOT = chan_slots();

  // Clock of each event within the block, counted from the dispatch slot
  localparam int unsigned T_NCO_READ = 2;
  localparam int unsigned T_NCO_START = 4;
  localparam int unsigned T_SAMPLE_READ = 6;
  localparam int unsigned STAGE_WINDOW[STAGES] = '{10, 16, 23, 33};
  localparam int unsigned T_S3_ISSUE = 28;
  localparam int unsigned T_S4_ISSUE = 40;

  typedef logic signed [HB_W-1:0] hb_t;

  typedef struct packed {
    logic flag;  // opening marker
    hb_t  re;
    hb_t  im;
  } hb_entry_t;

  localparam int unsigned HB_ENTRY_W = $bits(hb_entry_t);
  localparam int unsigned STATE_WORD_W = 2 * HB_ENTRY_W;

  // ---------------------------------------------------------------------------
  // BLOCK AND STREAM TAGS
  // ---------------------------------------------------------------------------
  // Block taken from the ready queue, one per 8-clock slot.
  typedef struct packed {
    logic valid;
    logic [LANE_CH_W-1:0] channel;
    logic half;
    logic [DECIM_W-1:0] decim;
    logic init;  // state starts from zero: cold opening or first use after reset
    logic signed [NCO_W-1:0] freq;
    logic [SEQ_TAG_W-1:0] seq;
  } block_t;

  // What the NCO needs about a block
  typedef struct packed {
    logic valid;
    logic [LANE_CH_W-1:0] channel;
    logic [DECIM_W-1:0] decim;
    logic signed [NCO_W-1:0] freq;
    logic [SEQ_TAG_W-1:0] seq;
  } nco_block_t;

  // What a halfband stage needs to know about one slot.
  typedef struct packed {
    logic valid;  // block uses this stage
    logic init;
    logic [LANE_CH_W-1:0] channel;
  } stage_plan_t;

  // Tag travelling with a sample through the mixer and the MAC engine.
  typedef struct packed {
    logic valid;
    logic [LANE_CH_W-1:0] channel;
    logic [DECIM_W-1:0] decim;
    logic [BLOCK_W-1:0] index;  // sample index within the block at this stage
    logic [SEQ_TAG_W-1:0] seq;
  } sample_tag_t;

  // Window of one halfband output: four symmetric pairs and the centre tap.
  typedef struct packed {
    hb_entry_t [3:0] newer;  // pair i, pair 0 outermost
    hb_entry_t [3:0] older;
    hb_entry_t centre;
    logic flag;  // marker of this output
  } hb_window_t;

  // Descriptor fields held from the opening request to the marked item. The
  // NCO frequency and the symbol period serve the first block, and the rest
  // leave with the marker for sd_mf and sd_det. The plan position and the
  // enable are read by no unit after sd_btp, and the carrier follows from
  // the lane and the channel.
  typedef struct packed {
    seq_t seq;
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    logic [UW_IDX_W-1:0] uw_index;
    uw_len_t uw_length;
    logic [APERTURE_W-1:0] aperture;
    logic [PERIOD_W-1:0] sym_period;
    logic [SYM_INC_W-1:0] sym_inc;
    rolloff_t rolloff;
    logic [3:0] tim_kp_shift;
    logic [3:0] tim_ki_shift;
    logic [3:0] car_kp_shift;
    logic [3:0] car_ki_shift;
    logic [WIN_TAN_W-1:0] win_tan;
    logic win_track;
    logic llr6;
  } tune_desc_t;

  // Descriptor at the marked item. Fields that no later unit reads are zero.
  function automatic burst_desc_t burst_desc_of(input tune_desc_t desc, input carrier_t carrier);
    burst_desc_t value;
    value = '0;
    value.seq = desc.seq;
    value.carrier = carrier;
    value.modulation = desc.modulation;
    value.length_m1 = desc.length_m1;
    value.uw_index = desc.uw_index;
    value.uw_length = desc.uw_length;
    value.aperture = desc.aperture;
    value.cfg.sym_period = desc.sym_period;
    value.cfg.sym_inc = desc.sym_inc;
    value.cfg.rolloff = desc.rolloff;
    value.cfg.tim_kp_shift = desc.tim_kp_shift;
    value.cfg.tim_ki_shift = desc.tim_ki_shift;
    value.cfg.car_kp_shift = desc.car_kp_shift;
    value.cfg.car_ki_shift = desc.car_ki_shift;
    value.cfg.win_tan = desc.win_tan;
    value.cfg.win_track = desc.win_track;
    value.cfg.llr6 = desc.llr6;
    return value;
  endfunction

  // Item queued for the lane output.
  typedef struct packed {
    logic [LANE_CH_W-1:0] channel;
    logic flag;
    logic [SEQ_TAG_W-1:0] seq;
    logic [BLOCK_W-1:0] index;
    cplx_t data;
  } out_entry_t;

endpackage
