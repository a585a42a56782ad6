// Sizes and internal types of the DMA.
package sd_dma_pkg;
  import sd_pkg::*;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned SLICE_WORDS = 64;  // staging words per carrier
  localparam int unsigned SLICE_W = $clog2(SLICE_WORDS);
  localparam int unsigned VWORD_W = 12;  // running staging word count per carrier
  localparam int unsigned NIB_W = VWORD_W + 4;  // same in nibbles
  localparam int unsigned LANE_CAR_W = LANE_CH_W;
  localparam int unsigned BANK_WORDS = LANE_CHANNELS * SLICE_WORDS / 2;  // even and odd banks
  localparam int unsigned SLOT_W = $clog2(TICKET_QUEUE_DEPTH);
  localparam int unsigned QCNT_W = $clog2(TICKET_QUEUE_DEPTH + 1);
  localparam int unsigned TAB_ADDR_W = LANE_CAR_W + SLOT_W;
  localparam int unsigned RING_WORD_W = RING_OFS_W - 3;
  localparam int unsigned BURST_WORDS_W = 11;  // 4064 symbols of 8PSK in 6-bit LLRs
  localparam int unsigned LLR_COUNT_W = 14;
  localparam int unsigned DESC_DEPTH = TICKET_QUEUE_DEPTH - 1;  // with the active one, every open ticket
  localparam int unsigned MAX_BEATS = 16;
  localparam int unsigned BEAT_W = 5;
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned OUTS_W = 3;
  localparam int unsigned WFIFO_DEPTH = 16;
  localparam int unsigned COMP_DEPTH = 8;
  localparam int unsigned REC_BEATS = 4;
  localparam int unsigned REC_IDX_W = 16;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_8 = 3'd3;

  // ---------------------------------------------------------------------------
  // TABLE ENTRIES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    mod_t modulation;
    logic llr6;
    logic signed [15:0] freq;
    logic signed [15:0] phase;
    logic signed [15:0] timing;
    logic [15:0] amplitude;
    logic signed [15:0] snr_db;
    logic [15:0] metric;
    logic signed [15:0] start_offset;
  } est_entry_t;

  typedef struct packed {
    logic [15:0] llr_length;
    logic [RING_OFS_W-1:0] ring_next;
    logic [RING_OFS_W-1:0] llr_offset;
  } alloc_entry_t;

  typedef struct packed {
    logic [SF_W-1:0] superframe;
    logic [ENTRY_W-1:0] entry;
    logic bank;
  } id_entry_t;

  // ---------------------------------------------------------------------------
  // INTERNAL EVENTS
  // ---------------------------------------------------------------------------
  // Staged burst handed from a lane packer to the AXI side
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    seq_t seq;
    logic [VWORD_W-1:0] start;
    logic [BURST_WORDS_W-1:0] words;
    logic [RING_WORD_W-1:0] offset;
  } desc_t;

  typedef struct packed {
    logic valid;
    carrier_t carrier;
    desc_t desc;
  } desc_push_t;

  // Outcome of an opened ticket, addressed by its queue slot
  typedef struct packed {
    logic valid;
    carrier_t carrier;
    seq_t seq;
    status_t status;
    reason_t reason;
  } seq_outcome_t;

  typedef struct packed {
    logic valid;
    carrier_t carrier;
    logic [SLOT_W-1:0] slot;
    logic alloc;
  } hdr_note_t;

  typedef struct packed {
    logic valid;
    carrier_t carrier;
    logic [SLOT_W-1:0] slot;
    reason_t reason;
  } drop_note_t;

  typedef struct packed {
    logic valid;
    logic [AXI_ADDR_W-1:0] addr;
    status_t status;
  } rec_buf_t;

endpackage
