// Internal types of the burst time plan.
package sd_btp_pkg;
  import sd_pkg::*;

  localparam int unsigned NEED_W = 24;  // burst intervals in clocks, saturating
  localparam int unsigned FRAC_W = 16;  // fraction bits of the symbol period
  localparam int unsigned SF_TAGS = 4;  // superframes tracked at once
  localparam int unsigned SF_TAG_W = 2;
  localparam int unsigned COUNT_W = 11;  // segment count
  localparam int unsigned ERR_W = 16;
  localparam int unsigned UNNOTED_DEPTH = 4;  // opened bursts awaiting their note
  localparam int unsigned LANE_COUNT_W = 4;
  localparam int unsigned APERTURE_MAX = 16;
  localparam int unsigned AGE_W = 8;  // top bits of the time base that age the last burst end

  // Carriers with plan state, by default the channels of both lanes. A
  // carrier uses the slot of its lane and low bits, so a reduced size keeps
  // carriers of both lanes. SD_PLAN_CARRIERS (a power of two, 2 or more)
  // shrinks it further for layout.
`ifdef SD_PLAN_CARRIERS
  localparam int unsigned PLAN_CARRIERS = `SD_PLAN_CARRIERS;
`else
  localparam int unsigned PLAN_CARRIERS = NUM_LANES * LANE_CHANNELS;
`endif
  localparam int unsigned PLAN_SLOT_W = $clog2(PLAN_CARRIERS);
  localparam int unsigned LANE_SLOTS = PLAN_CARRIERS / NUM_LANES;

  typedef logic [PLAN_SLOT_W-1:0] plan_slot_t;

  // Products of the time conversion, unsigned 36.16 and smaller
  localparam int unsigned PROD_S_W = START_W + PERIOD_W;
  localparam int unsigned PROD_A_W = 6 + PERIOD_W;
  localparam int unsigned PROD_L_W = LEN_M1_W + 1 + PERIOD_W;

  // Carrier settings RAM, two words per carrier and bank
  localparam int unsigned CFG_WORD_W = 64;
  localparam logic [2:0] CFG_WORD_LAST = 3'd5;  // window words 6 and 7 are reserved
  localparam int unsigned CFG_NCO_LSB = 0;  // word 0
  localparam int unsigned CFG_PERIOD_LSB = 32;
  localparam int unsigned CFG_INC_LSB = 0;  // word 1
  localparam int unsigned CFG_GAINS_LSB = 24;
  localparam int unsigned CFG_TAN_LSB = 40;
  localparam int unsigned CFG_MODE_LSB = 56;  // roll-off, WIN_TRACK, LLR6

  // Plan entry as stored, without its reserved bits
  typedef struct packed {
    logic [APERTURE_W-1:0] aperture;
    logic [UW_IDX_W-1:0] uw_index;
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    logic [START_W-1:0] start;
    carrier_t carrier;
  } stored_entry_t;

  localparam int unsigned STORED_W = $bits(stored_entry_t);

  // Settings that must match while a carrier's chain is running
  typedef struct packed {
    logic signed [NCO_W-1:0] nco_freq;
    logic [PERIOD_W-1:0] sym_period;
    logic [SYM_INC_W-1:0] sym_inc;
    rolloff_t rolloff;
    logic [3:0] tim_kp_shift;
    logic [3:0] tim_ki_shift;
  } chain_cfg_t;

  // Superframe table entry, indexed by the two low bits of its number
  typedef struct packed {
    logic  known;
    logic  bank;
    time_t start;
  } sf_info_t;

  typedef enum logic [1:0] {
    PTR_WAIT = 2'd0,  // current superframe exhausted, next one undecided
    PTR_ADV  = 2'd1,  // engine must move to the next entry
    PTR_BUSY = 2'd2,  // entry in the fetch pipeline
    PTR_SLOT = 2'd3   // entry converted, waiting for its opening
  } ptr_state_t;

  typedef struct packed {
    logic [SF_W-1:0] superframe;
    logic bank;
    logic [ENTRY_W-1:0] entry;
    logic [COUNT_W-1:0] left;  // entries after this one in the superframe
  } ptr_t;

  // Prefetched entry with its times
  typedef struct packed {
    mod_t modulation;
    logic [LEN_M1_W-1:0] length_m1;
    logic [UW_IDX_W-1:0] uw_index;
    uw_len_t uw_length;
    logic [APERTURE_W-1:0] aperture;
    carrier_cfg_t cfg;
    time_t t_end;
    logic [NEED_W-1:0] need;  // feed from the opening, clocks
    logic [NEED_W-1:0] lowered;  // feed from a detection, clocks
    logic overlap;
    logic differ;
    logic payload_bad;
  } slot_t;

  // Entry due for its ticket
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    ptr_t ptr;
    slot_t slot;
    logic [OPEN_LATE_W-1:0] late;  // clocks after the opening instant, saturating
  } cand_t;

  function automatic plan_slot_t plan_slot(input carrier_t carrier);
    plan_slot_t slot;
    slot = plan_slot_t'(carrier & carrier_t'(LANE_SLOTS - 1));
    slot[PLAN_SLOT_W-1] = lane_of(carrier);
    return slot;
  endfunction

  function automatic carrier_t plan_carrier(input int unsigned slot);
    return carrier_t'((slot / LANE_SLOTS) * (NUM_CARRIERS / NUM_LANES) + slot % LANE_SLOTS);
  endfunction

  // Instants are compared through their difference modulo 2^48, so the order
  // holds across the wrap of the time base for instants less than 2^47 apart.
  function automatic logic time_before(input time_t a, input time_t b);
    time_t difference;
    difference = a - b;
    return difference[TIME_W-1];
  endfunction

endpackage
