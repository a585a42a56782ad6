// AXI side of the DMA: staged bursts, write issue, responses and outcomes.
module sd_dma_axi
  import sd_pkg::*;
  import sd_dma_pkg::*;
(
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  llr_ring_cfg_t [NUM_CARRIERS-1:0]                         i_llr_ring,
    // lanes
    input  desc_push_t    [   NUM_LANES-1:0]                         i_desc,
    output logic          [NUM_CARRIERS-1:0]                         o_desc_full,
    input  drop_note_t    [   NUM_LANES-1:0]                         i_drop,
    output logic          [NUM_CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] o_slot_dropped,
    input  logic          [NUM_CARRIERS-1:0][           VWORD_W-1:0] i_done_word,
    output logic          [NUM_CARRIERS-1:0][           VWORD_W-1:0] o_out_word,
    output logic          [   NUM_LANES-1:0]                         o_rd_en,
    output logic          [  LANE_CAR_W-1:0]                         o_rd_carrier,
    output logic          [     VWORD_W-1:0]                         o_rd_word,
    input  logic          [   NUM_LANES-1:0][        AXI_DATA_W-1:0] i_rd_data,
    // sequencer
    input  rec_buf_t                                                 i_rec,
    output logic          [             1:0]                         o_rec_beat,
    input  logic          [  AXI_DATA_W-1:0]                         i_rec_word,
    output logic                                                     o_rec_take,
    output logic                                                     o_rec_ack,
    output seq_outcome_t                                             o_outcome,
    // events
    output logic                                                     o_rec_written,
    output logic                                                     o_detected,
    output logic                                                     o_dropped,
    output logic                                                     o_bus_error,
    output logic                                                     o_idle,
    // AXI4 write master
    output logic          [    AXI_ID_W-1:0]                         o_awid,
    output logic          [  AXI_ADDR_W-1:0]                         o_awaddr,
    output logic          [             7:0]                         o_awlen,
    output logic          [             2:0]                         o_awsize,
    output logic          [             1:0]                         o_awburst,
    output logic          [             3:0]                         o_awcache,
    output logic          [             2:0]                         o_awprot,
    output logic                                                     o_awvalid,
    input  logic                                                     i_awready,
    output logic          [  AXI_DATA_W-1:0]                         o_wdata,
    output logic          [  AXI_STRB_W-1:0]                         o_wstrb,
    output logic                                                     o_wlast,
    output logic                                                     o_wvalid,
    input  logic                                                     i_wready,
    input  logic          [    AXI_ID_W-1:0]                         i_bid,
    input  logic          [             1:0]                         i_bresp,
    input  logic                                                     i_bvalid,
    output logic                                                     o_bready
);

  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH + 1);
  localparam int unsigned CREDIT_W = $clog2(WFIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    ENG_IDLE,
    ENG_READ,
    ENG_RECORD
  } engine_t;

  typedef enum logic [1:0] {
    CAND_NONE,
    CAND_CHUNK,
    CAND_MARKER
  } cand_t;

  typedef struct packed {
    logic marker;  // no write, only the burst's end
    logic record;
    carrier_t carrier;
    logic [SLOT_W-1:0] slot;
    seq_t seq;
    logic last;  // last entry of an LLR burst
    status_t status;  // record status
  } comp_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [3:0] len;
  } aw_t;

  typedef struct packed {
    logic last;
    logic [AXI_DATA_W-1:0] data;
  } w_t;

  // ---------------------------------------------------------------------------
  // DROP FLAGS PER TICKET SLOT
  // ---------------------------------------------------------------------------
  reason_t [NUM_CARRIERS-1:0][TICKET_QUEUE_DEPTH-1:0] drop_r;
  logic                                               b_fire;
  comp_t                                              comp_head;
  logic                                               comp_valid;
  logic                                               b_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_desc[lane].valid) drop_r[i_desc[lane].carrier][i_desc[lane].desc.slot] <= REASON_NONE;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_drop[lane].valid && drop_r[i_drop[lane].carrier][i_drop[lane].slot] == REASON_NONE) begin
          drop_r[i_drop[lane].carrier][i_drop[lane].slot] <= i_drop[lane].reason;
        end
      end
      if (b_fire && !comp_head.record && b_error
          && drop_r[comp_head.carrier][comp_head.slot] == REASON_NONE) begin
        drop_r[comp_head.carrier][comp_head.slot] <= REASON_BUS_ERROR;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int s = 0; s < TICKET_QUEUE_DEPTH; s++)
      o_slot_dropped[c][s] = drop_r[c][s] != REASON_NONE;
    end
  end

  engine_t                                        state_r;
  carrier_t                                       eng_carrier_r;

  // ---------------------------------------------------------------------------
  // STAGED BURSTS PER CARRIER
  // ---------------------------------------------------------------------------
  desc_t    [NUM_CARRIERS-1:0][   DESC_DEPTH-1:0] desc_r;
  logic     [NUM_CARRIERS-1:0][   DESC_CNT_W-1:0] desc_count_r;

  // active burst
  logic     [NUM_CARRIERS-1:0]                    act_r;
  logic     [NUM_CARRIERS-1:0][       SLOT_W-1:0] act_slot_r;
  seq_t     [NUM_CARRIERS-1:0]                    act_seq_r;
  logic     [NUM_CARRIERS-1:0][BURST_WORDS_W-1:0] act_left_r;
  logic     [NUM_CARRIERS-1:0][  RING_WORD_W-1:0] act_offset_r;
  logic     [NUM_CARRIERS-1:0][      VWORD_W-1:0] out_word_r;

  logic     [NUM_CARRIERS-1:0]                    load;
  logic     [NUM_CARRIERS-1:0]                    push;
  desc_t    [NUM_CARRIERS-1:0]                    push_desc;

  always_comb begin
    push = '0;
    push_desc = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_desc[lane].valid) begin
        push[i_desc[lane].carrier] = 1'b1;
        push_desc[i_desc[lane].carrier] = i_desc[lane].desc;
      end
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      load[c] = !act_r[c] && desc_count_r[c] != '0
          && !(state_r == ENG_READ && eng_carrier_r == carrier_t'(c));
      o_desc_full[c] = desc_count_r[c] == DESC_CNT_W'(DESC_DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_count_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        desc_count_r[c] <= desc_count_r[c] + DESC_CNT_W'(push[c]) - DESC_CNT_W'(load[c]);
      end
    end
  end

  // Shift queue: entry 0 is the oldest
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (load[c]) begin
        for (int k = 0; k < DESC_DEPTH - 1; k++) desc_r[c][k] <= desc_r[c][k+1];
      end
      if (push[c]) begin
        desc_r[c][load[c]?desc_count_r[c]-1'b1 : desc_count_r[c]] <= push_desc[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CANDIDATES
  // ---------------------------------------------------------------------------
  // Registered from the previous clock's state. The engine masks the carrier
  // it served in the previous clock, whose candidate is one step behind.
  // The write address is registered with the length, so that both come from
  // the same LLR_BASE when software writes it in the clock before issue.
  cand_t [NUM_CARRIERS-1:0]                      cand_r;
  cand_t [NUM_CARRIERS-1:0]                      cand_nxt;
  logic  [NUM_CARRIERS-1:0][         BEAT_W-1:0] cand_len_r;
  logic  [NUM_CARRIERS-1:0][         BEAT_W-1:0] cand_len_nxt;
  logic  [NUM_CARRIERS-1:0][AXI_ADDR_W-1:3]      cand_addr_r;  // 8-byte words
  logic  [NUM_CARRIERS-1:0][AXI_ADDR_W-1:3]      cand_addr_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      logic [VWORD_W-1:0] avail;
      logic [9:0] to_page;
      logic [RING_WORD_W-1:0] to_end;
      logic [BEAT_W-1:0] len;
      avail = i_done_word[c] - out_word_r[c];
      cand_addr_nxt[c] = i_llr_ring[c].base[AXI_ADDR_W-1:3] + (AXI_ADDR_W - 3)'(act_offset_r[c]);
      to_page = 10'd512 - {1'b0, cand_addr_nxt[c][11:3]};
      to_end = i_llr_ring[c].size[RING_OFS_W-1:3] - act_offset_r[c];
      len = BEAT_W'(MAX_BEATS);
      if (to_page < 10'(MAX_BEATS)) len = BEAT_W'(to_page);
      if (to_end < RING_WORD_W'(len)) len = BEAT_W'(to_end);
      if (act_left_r[c] < BURST_WORDS_W'(len)) len = BEAT_W'(act_left_r[c]);
      cand_len_nxt[c] = len;
      if (!act_r[c]) cand_nxt[c] = CAND_NONE;
      else if (drop_r[c][act_slot_r[c]] != REASON_NONE) cand_nxt[c] = CAND_MARKER;
      else if (len != '0 && avail >= VWORD_W'(len)) cand_nxt[c] = CAND_CHUNK;
      else cand_nxt[c] = CAND_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cand_r <= '{default: CAND_NONE};
    else cand_r <= cand_nxt;
  end

  always_ff @(posedge i_clk) begin
    cand_len_r  <= cand_len_nxt;
    cand_addr_r <= cand_addr_nxt;
  end

  // ---------------------------------------------------------------------------
  // ISSUE ENGINE
  // ---------------------------------------------------------------------------
  logic     [              BEAT_W-1:0] eng_left_r;
  logic     [                     1:0] rec_beat_r;
  logic     [        NUM_CARRIERS-1:0] mask_r;
  carrier_t                            rr_r;
  logic                                rec_first_r;  // records take turns with LLR bursts
  logic     [              OUTS_W-1:0] outs_r;
  logic     [            CREDIT_W-1:0] credit_r;
  logic     [                     1:0] rd_valid_r;
  logic     [                     1:0] rd_last_r;
  logic     [                     1:0] rd_lane_r;

  logic                                comp_room;
  logic     [$clog2(COMP_DEPTH+1)-1:0] comp_count;
  logic                                aw_push;
  aw_t                                 aw_data;
  logic                                comp_push;
  comp_t                               comp_data;
  logic                                w_push;
  w_t                                  w_data;
  logic                                w_pop;
  logic                                aw_pop;

  logic     [        NUM_CARRIERS-1:0] llr_ok;
  logic                                llr_found;
  carrier_t                            llr_carrier;
  logic                                rec_ok;
  logic                                do_rec;
  logic                                do_llr;
  logic                                do_chunk;
  logic                                do_marker;
  logic     [              BEAT_W-1:0] chunk_len;
  logic                                rd_active;
  carrier_t                            rd_carrier;

  assign comp_room = comp_count < ($clog2(COMP_DEPTH + 1))'(COMP_DEPTH);

  always_comb begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      case (cand_r[c])
        CAND_MARKER: llr_ok[c] = comp_room;
        CAND_CHUNK:
        llr_ok[c] = comp_room && outs_r < OUTS_W'(MAX_OUTSTANDING)
            && credit_r >= CREDIT_W'(cand_len_r[c]);
        default: llr_ok[c] = 1'b0;
      endcase
      if (mask_r[c]) llr_ok[c] = 1'b0;
    end
    llr_found   = 1'b0;
    llr_carrier = '0;
    for (int k = 0; k < NUM_CARRIERS; k++) begin
      carrier_t probe;
      probe = rr_r + carrier_t'(k);
      if (!llr_found && llr_ok[probe]) begin
        llr_found   = 1'b1;
        llr_carrier = probe;
      end
    end
  end

  // Record words bypass the staging read, so no read may still be in flight
  assign rec_ok = i_rec.valid && comp_room && outs_r < OUTS_W'(MAX_OUTSTANDING)
      && credit_r >= CREDIT_W'(REC_BEATS) && rd_valid_r == '0;
  assign do_rec = state_r == ENG_IDLE && rec_ok && (rec_first_r || !llr_found);
  assign do_llr = state_r == ENG_IDLE && llr_found && !do_rec;

  // A drop flag set since the candidate was registered turns a chunk into a marker
  assign do_marker = do_llr && (cand_r[llr_carrier] == CAND_MARKER
      || drop_r[llr_carrier][act_slot_r[llr_carrier]] != REASON_NONE);
  assign do_chunk = do_llr && !do_marker;
  assign chunk_len = cand_len_r[llr_carrier];

  // Staging reads, one word per clock
  assign rd_active = do_chunk || state_r == ENG_READ;
  assign rd_carrier = do_chunk ? llr_carrier : eng_carrier_r;

  always_comb begin
    o_rd_en = '0;
    o_rd_en[lane_of(rd_carrier)] = rd_active;
  end
  assign o_rd_carrier = rd_carrier[LANE_CAR_W-1:0];
  assign o_rd_word = out_word_r[rd_carrier];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ENG_IDLE;
      mask_r      <= '0;
      rr_r        <= '0;
      rec_first_r <= 1'b0;
      rd_valid_r  <= '0;
    end else begin
      mask_r <= '0;
      rd_valid_r <= {rd_valid_r[0], rd_active};
      case (state_r)
        ENG_IDLE: begin
          if (do_rec) begin
            state_r <= ENG_RECORD;
            rec_first_r <= 1'b0;
          end else if (do_llr) begin
            mask_r[llr_carrier] <= 1'b1;
            rr_r <= llr_carrier + 1'b1;
            rec_first_r <= 1'b1;
            if (do_chunk && chunk_len != BEAT_W'(1)) state_r <= ENG_READ;
          end
        end
        ENG_READ: begin
          mask_r[eng_carrier_r] <= 1'b1;
          if (eng_left_r == BEAT_W'(1)) state_r <= ENG_IDLE;
        end
        ENG_RECORD: begin
          if (rec_beat_r == 2'd3) state_r <= ENG_IDLE;
        end
        default: state_r <= ENG_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_chunk) begin
      eng_carrier_r <= llr_carrier;
      eng_left_r    <= chunk_len - 1'b1;
    end else if (state_r == ENG_READ) begin
      eng_left_r <= eng_left_r - 1'b1;
    end
    if (do_rec) rec_beat_r <= 2'd0;
    else if (state_r == ENG_RECORD) rec_beat_r <= rec_beat_r + 1'b1;
    rd_lane_r[0] <= lane_of(rd_carrier);
    rd_last_r[0] <= do_chunk ? chunk_len == BEAT_W'(1) : eng_left_r == BEAT_W'(1);
    rd_lane_r[1] <= rd_lane_r[0];
    rd_last_r[1] <= rd_last_r[0];
  end

  // Active burst bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r <= '0;
      out_word_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (load[c]) begin
          act_r[c] <= 1'b1;
          out_word_r[c] <= desc_r[c][0].start;
        end
      end
      if (rd_active) out_word_r[rd_carrier] <= out_word_r[rd_carrier] + 1'b1;
      if (do_chunk && BURST_WORDS_W'(chunk_len) == act_left_r[llr_carrier])
        act_r[llr_carrier] <= 1'b0;
      if (do_marker) begin
        act_r[llr_carrier] <= 1'b0;
        // skip what the dropped burst left in staging
        if (desc_count_r[llr_carrier] == '0) out_word_r[llr_carrier] <= i_done_word[llr_carrier];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (load[c]) begin
        logic [RING_WORD_W-1:0] offset;
        offset = desc_r[c][0].offset;
        if (offset >= i_llr_ring[c].size[RING_OFS_W-1:3]) offset = '0;
        act_slot_r[c]   <= desc_r[c][0].slot;
        act_seq_r[c]    <= desc_r[c][0].seq;
        act_left_r[c]   <= desc_r[c][0].words;
        act_offset_r[c] <= offset;
      end
    end
    if (do_chunk) begin
      act_left_r[llr_carrier] <= act_left_r[llr_carrier] - BURST_WORDS_W'(chunk_len);
      if (act_offset_r[llr_carrier] + RING_WORD_W'(chunk_len)
          >= i_llr_ring[llr_carrier].size[RING_OFS_W-1:3]) begin
        act_offset_r[llr_carrier] <= '0;
      end else begin
        act_offset_r[llr_carrier] <= act_offset_r[llr_carrier] + RING_WORD_W'(chunk_len);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  logic [AXI_ADDR_W-1:0] llr_addr;
  assign llr_addr = {cand_addr_r[llr_carrier], 3'b000};

  always_comb begin
    aw_push = do_rec || do_chunk;
    aw_data.addr = do_rec ? i_rec.addr : llr_addr;
    aw_data.len = do_rec ? 4'(REC_BEATS - 1) : 4'(chunk_len - 1'b1);

    comp_push = do_rec || do_llr;
    comp_data = '0;
    comp_data.marker = do_marker;
    comp_data.record = do_rec;
    comp_data.carrier = llr_carrier;
    comp_data.slot = act_slot_r[llr_carrier];
    comp_data.seq = act_seq_r[llr_carrier];
    comp_data.last = do_marker || BURST_WORDS_W'(chunk_len) == act_left_r[llr_carrier];
    comp_data.status = i_rec.status;

    w_push = rd_valid_r[1] || state_r == ENG_RECORD;
    if (state_r == ENG_RECORD) begin
      w_data.data = i_rec_word;
      w_data.last = rec_beat_r == 2'd3;
    end else begin
      w_data.data = i_rd_data[rd_lane_r[1]];
      w_data.last = rd_last_r[1];
    end
  end

  assign o_rec_take = state_r == ENG_RECORD && rec_beat_r == 2'd3;
  assign o_rec_beat = rec_beat_r;

  aw_t  aw_head;
  logic aw_valid;
  w_t   w_head;
  logic w_valid;

  sd_dma_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_push),
      .i_data (aw_data),
      .i_pop  (aw_pop),
      .o_data (aw_head),
      .o_valid(aw_valid),
      .o_count()
  );

  sd_dma_fifo #(
      .WIDTH($bits(w_t)),
      .DEPTH(WFIFO_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (w_push),
      .i_data (w_data),
      .i_pop  (w_pop),
      .o_data (w_head),
      .o_valid(w_valid),
      .o_count()
  );

  sd_dma_fifo #(
      .WIDTH($bits(comp_t)),
      .DEPTH(COMP_DEPTH)
  ) u_comp_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (comp_push),
      .i_data (comp_data),
      .i_pop  (b_fire || (comp_valid && comp_head.marker)),
      .o_data (comp_head),
      .o_valid(comp_valid),
      .o_count(comp_count)
  );

  // ---------------------------------------------------------------------------
  // AXI CHANNELS
  // ---------------------------------------------------------------------------
  assign o_awid    = '0;
  assign o_awaddr  = aw_head.addr;
  assign o_awlen   = {4'd0, aw_head.len};
  assign o_awsize  = AXI_SIZE_8;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = AXI_CACHE_MODIFIABLE;
  assign o_awprot  = 3'b000;
  assign o_awvalid = aw_valid;
  assign aw_pop    = aw_valid && i_awready;

  assign o_wdata   = w_head.data;
  assign o_wstrb   = '1;
  assign o_wlast   = w_head.last;
  assign o_wvalid  = w_valid;
  assign w_pop     = w_valid && i_wready;

  // Responses come back in issue order on the single ID
  assign o_bready  = comp_valid && !comp_head.marker;
  assign b_fire    = o_bready && i_bvalid;
  assign b_error   = i_bresp != AXI_RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outs_r   <= '0;
      credit_r <= CREDIT_W'(WFIFO_DEPTH);
    end else begin
      outs_r <= outs_r + OUTS_W'(aw_push) - OUTS_W'(b_fire);
      credit_r <= credit_r + CREDIT_W'(w_pop)
          - (do_rec ? CREDIT_W'(REC_BEATS) : do_chunk ? CREDIT_W'(chunk_len) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // OUTCOMES AND EVENTS
  // ---------------------------------------------------------------------------
  reason_t head_reason;

  always_comb begin
    head_reason = drop_r[comp_head.carrier][comp_head.slot];
    if (head_reason == REASON_NONE && b_fire && b_error) head_reason = REASON_BUS_ERROR;
    o_outcome = '0;
    o_outcome.valid = comp_valid && !comp_head.record && comp_head.last
        && (comp_head.marker || b_fire);
    o_outcome.carrier = comp_head.carrier;
    o_outcome.seq = comp_head.seq;
    o_outcome.status = head_reason == REASON_NONE ? STATUS_DETECTED : STATUS_DROPPED;
    o_outcome.reason = head_reason;
  end

  assign o_rec_ack     = b_fire && comp_head.record;
  assign o_rec_written = o_rec_ack;
  assign o_detected    = o_rec_ack && comp_head.status == STATUS_DETECTED;
  assign o_dropped     = o_rec_ack && comp_head.status == STATUS_DROPPED;
  assign o_bus_error   = b_fire && b_error;

  for (genvar c = 0; c < NUM_CARRIERS; c++) begin : g_out_word
    assign o_out_word[c] = out_word_r[c];
  end

  always_comb begin
    o_idle = state_r == ENG_IDLE && !comp_valid && !aw_valid && !w_valid && outs_r == '0
        && rd_valid_r == '0 && act_r == '0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (desc_count_r[c] != '0) o_idle = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_awvalid && !i_awready) |=> (o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  )));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wvalid && !i_wready) |=> (o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wlast
  )));
  a_no_page_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> ({1'b0, o_awaddr[11:0]} + 13'({o_awlen[3:0] + 5'd1, 3'b000})) <= 13'd4096);
  a_len_within_16 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid |-> o_awlen <= 8'd15);
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outs_r <= OUTS_W'(MAX_OUTSTANDING));
  a_addr_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_awvalid |-> o_awaddr[2:0] == 3'b000);
  a_no_beat_of_dropped_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      do_chunk |-> drop_r[llr_carrier][act_slot_r[llr_carrier]] == REASON_NONE);
  a_chunk_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_chunk |-> chunk_len != '0);
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_W'(WFIFO_DEPTH));
  a_marker_has_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (comp_valid && comp_head.marker) |-> drop_r[comp_head.carrier][comp_head.slot] != REASON_NONE);
  a_one_push_per_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_desc[0].valid && i_desc[1].valid) |-> i_desc[0].carrier != i_desc[1].carrier);
  a_desc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_desc[0].valid) |-> !o_desc_full[i_desc[0].carrier]);
  a_bid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_fire |-> i_bid == '0);
`endif

endmodule
