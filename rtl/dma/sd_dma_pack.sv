// Lane packer of the DMA: LLR space allocation, LLR packing and staging.
module sd_dma_pack
  import sd_pkg::*;
  import sd_dma_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  llr_item_t                                                 i_llr,
    input  dma_hdr_t                                                  i_hdr,
    input  llr_ring_cfg_t [LANE_CHANNELS-1:0]                         i_ring,
    output logic          [LANE_CHANNELS-1:0][        RING_OFS_W-1:0] o_llr_wr,
    // staged bursts
    output desc_push_t                                                o_desc,
    input  logic          [LANE_CHANNELS-1:0]                         i_desc_full,
    output drop_note_t                                                o_drop,
    input  logic          [LANE_CHANNELS-1:0][TICKET_QUEUE_DEPTH-1:0] i_slot_dropped,
    output logic          [LANE_CHANNELS-1:0][           VWORD_W-1:0] o_done_word,
    input  logic          [LANE_CHANNELS-1:0][           VWORD_W-1:0] i_out_word,
    // staging read
    input  logic                                                      i_rd_en,
    input  logic          [   LANE_CAR_W-1:0]                         i_rd_carrier,
    input  logic          [      VWORD_W-1:0]                         i_rd_word,
    output logic          [   AXI_DATA_W-1:0]                         o_rd_data,
    // sequencer
    output hdr_note_t                                                 o_hdr_note,
    output seq_outcome_t                                              o_outcome,
    input  logic                                                      i_tab_rd,
    input  logic          [   TAB_ADDR_W-1:0]                         i_tab_addr,
    output est_entry_t                                                o_est,
    output alloc_entry_t                                              o_alloc,
    output logic                                                      o_idle
);

  localparam int unsigned WIN_W = 2 * AXI_DATA_W;

  // The entry tables hold 32 words. They are declared with 64, the depth of the
  // smallest macro, so that they sit in SRAM rather than in 5,700 flops per lane.
  localparam int unsigned TAB_WORDS = 64;
  localparam int unsigned TAB_PAD_W = $clog2(TAB_WORDS) - TAB_ADDR_W;

  localparam int unsigned SUM_W = LLR_COUNT_W + 1;

  // Carrier 8 has no channel. When it falls in this lane, its per-carrier
  // state is held at zero, so synthesis removes those registers.
  localparam bit HAS_UNUSED = (UNUSED_CARRIER >> (CARRIER_W - 1)) == LANE;
  localparam logic [LANE_CAR_W-1:0] UNUSED_CH = LANE_CAR_W'(UNUSED_CARRIER);

  // ---------------------------------------------------------------------------
  // STAGE 1: ITEM, LLR BYTES AND WORDS
  // ---------------------------------------------------------------------------
  logic                           s1_valid_r;
  llr_item_t                      s1_item_r;
  seq_t                           s1_seq_r;
  logic       [  LLR_COUNT_W-1:0] s1_bytes_r;
  logic       [BURST_WORDS_W-1:0] s1_words_r;
  logic                           s1_llr6_r;
  logic                           hdr_in;
  est_entry_t                     est_wdata;
  logic       [        SUM_W-1:0] length_lo;
  logic       [        SUM_W-1:0] length_hi;
  logic       [        SUM_W-1:0] words_sum;
  logic       [        SUM_W-1:0] bytes_sum;

  // The payload has bits * (length_m1 + 1 - uw) LLRs. The constant part
  // bits * (1 - uw) and the rounding are one operand of a three-input sum.
  function automatic logic [SUM_W-1:0] count_bias(input mod_t modulation, input uw_len_t uw_length,
                                                  input logic [3:0] round);
    logic [SUM_W-1:0] uw_m1;
    uw_m1 = SUM_W'(uw_symbols(uw_length)) - 1'b1;
    case (modulation)
      MOD_BPSK: return SUM_W'(round) - uw_m1;
      MOD_8PSK: return SUM_W'(round) - uw_m1 - {uw_m1[SUM_W-2:0], 1'b0};
      default:  return SUM_W'(round) - {uw_m1[SUM_W-2:0], 1'b0};
    endcase
  endfunction

  // bits * length_m1 as two terms
  always_comb begin
    case (i_hdr.desc.modulation)
      MOD_BPSK: begin
        length_lo = SUM_W'(i_hdr.desc.length_m1);
        length_hi = '0;
      end
      MOD_8PSK: begin
        length_lo = SUM_W'(i_hdr.desc.length_m1);
        length_hi = SUM_W'({i_hdr.desc.length_m1, 1'b0});
      end
      default: begin
        length_lo = SUM_W'({i_hdr.desc.length_m1, 1'b0});
        length_hi = '0;
      end
    endcase
    if (i_hdr.desc.llr6) begin
      words_sum = length_lo + length_hi +
          count_bias(i_hdr.desc.modulation, i_hdr.desc.uw_length, 4'd7);
      bytes_sum = length_lo + length_hi +
          count_bias(i_hdr.desc.modulation, i_hdr.desc.uw_length, 4'd0);
    end else begin
      words_sum = length_lo + length_hi +
          count_bias(i_hdr.desc.modulation, i_hdr.desc.uw_length, 4'd15);
      bytes_sum = length_lo + length_hi +
          count_bias(i_hdr.desc.modulation, i_hdr.desc.uw_length, 4'd1);
    end
  end

  always_comb begin
    est_wdata              = '0;
    est_wdata.modulation   = i_hdr.desc.modulation;
    est_wdata.llr6         = i_hdr.desc.llr6;
    est_wdata.freq         = i_hdr.freq;
    est_wdata.phase        = i_hdr.phase;
    est_wdata.timing       = i_hdr.timing;
    est_wdata.amplitude    = i_hdr.amplitude;
    est_wdata.snr_db       = i_hdr.snr_db;
    est_wdata.metric       = i_hdr.metric;
    est_wdata.start_offset = i_hdr.start_offset;
  end

  assign hdr_in = i_llr.valid && i_llr.first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s1_valid_r <= 1'b0;
    else s1_valid_r <= i_llr.valid;
  end

  // Stage registers load in every clock. An item is read only while its
  // valid is set, and the header fields only with the first item. The item
  // register of sd_map and the header register of sd_trk hold while the lane
  // is idle.
  always_ff @(posedge i_clk) begin
    s1_item_r <= i_llr;
    s1_seq_r  <= i_hdr.desc.seq;
    s1_llr6_r <= i_hdr.desc.llr6;
    if (i_hdr.desc.llr6) begin
      s1_bytes_r <= LLR_COUNT_W'(bytes_sum);
      s1_words_r <= BURST_WORDS_W'(words_sum >> 3);
    end else begin
      s1_bytes_r <= LLR_COUNT_W'(bytes_sum >> 1);
      s1_words_r <= BURST_WORDS_W'(words_sum >> 4);
    end
  end

  // Estimates go to the table at once, keyed by carrier and queue slot
  sd_ram_tp #(
      .WORDS(TAB_WORDS),
      .WIDTH($bits(est_entry_t))
  ) u_est_ram (
      .i_clk  (i_clk),
      .i_wen  (hdr_in),
      .i_waddr({TAB_PAD_W'(0), i_llr.carrier[LANE_CAR_W-1:0], i_hdr.desc.seq[SLOT_W-1:0]}),
      .i_wdata(est_wdata),
      .i_wmask({$bits(est_entry_t) {1'b1}}),
      .i_ren  (i_tab_rd),
      .i_raddr({TAB_PAD_W'(0), i_tab_addr}),
      .o_rdata(o_est)
  );

  // ---------------------------------------------------------------------------
  // STAGE 2: RING DISTANCES
  // ---------------------------------------------------------------------------
  logic        [LANE_CHANNELS-1:0][RING_WORD_W-1:0] wr_r;  // allocation offsets in words

  logic                                             s2_valid_r;
  llr_item_t                                        s2_item_r;
  seq_t                                             s2_seq_r;
  logic                                             s2_llr6_r;
  logic        [  LLR_COUNT_W-1:0]                  s2_bytes_r;
  logic        [BURST_WORDS_W-1:0]                  s2_words_r;
  logic signed [  RING_WORD_W+1:0]                  s2_used_r;  // wr - rd
  logic signed [  RING_WORD_W+1:0]                  s2_limit_r;  // size - words
  logic        [  RING_WORD_W+1:0]                  s2_end_r;  // wr + words
  logic        [  RING_WORD_W-1:0]                  s2_start_r;
  logic        [  RING_WORD_W-1:0]                  s2_size_r;
  logic        [  RING_WORD_W-1:0]                  s2_rd_r;
  logic        [   LANE_CAR_W-1:0]                  s1_index;
  logic        [  RING_WORD_W-1:0]                  s1_wr;
  logic        [  RING_WORD_W-1:0]                  s1_rd;
  logic        [  RING_WORD_W-1:0]                  s1_size;
  logic                                             s1_wr_past;
  logic                                             s1_rd_past;
  logic signed [  RING_WORD_W+1:0]                  s1_used;

  assign s1_index = s1_item_r.carrier[LANE_CAR_W-1:0];
  assign s1_wr = wr_r[s1_index];
  assign s1_rd = i_ring[s1_index].rd[RING_OFS_W-1:3];
  assign s1_size = i_ring[s1_index].size[RING_OFS_W-1:3];

  // Offsets past a ring that software has cut count as 0. The compares run
  // beside the distance arithmetic, and the register inputs pick the result.
  assign s1_wr_past = s1_wr >= s1_size;
  assign s1_rd_past = s1_rd >= s1_size;

  always_comb begin
    case ({
      s1_wr_past, s1_rd_past
    })
      2'b00:   s1_used = $signed({2'b00, s1_wr}) - $signed({2'b00, s1_rd});
      2'b01:   s1_used = $signed({2'b00, s1_wr});
      2'b10:   s1_used = -$signed({2'b00, s1_rd});
      default: s1_used = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s2_valid_r <= 1'b0;
    else s2_valid_r <= s1_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s2_item_r  <= s1_item_r;
    s2_seq_r   <= s1_seq_r;
    s2_llr6_r  <= s1_llr6_r;
    s2_bytes_r <= s1_bytes_r;
    s2_words_r <= s1_words_r;
    s2_used_r  <= s1_used;
    s2_limit_r <= $signed({2'b00, s1_size}) - $signed((RING_WORD_W + 2)'(s1_words_r));
    if (s1_wr_past) s2_end_r <= (RING_WORD_W + 2)'(s1_words_r);
    else s2_end_r <= {2'b00, s1_wr} + (RING_WORD_W + 2)'(s1_words_r);
    s2_start_r <= s1_wr_past ? '0 : s1_wr;
    s2_size_r <= s1_size;
    s2_rd_r <= s1_rd_past ? '0 : s1_rd;
  end

  // ---------------------------------------------------------------------------
  // STAGE 3: FIT CHECK AND ALLOCATION
  // ---------------------------------------------------------------------------
  logic                           fits;
  logic signed  [RING_WORD_W+1:0] end_minus_rd;
  logic signed  [RING_WORD_W+1:0] end_minus_size;
  logic         [RING_WORD_W-1:0] new_wr;
  logic                           alloc_now;
  logic         [ LANE_CAR_W-1:0] s2_index;
  alloc_entry_t                   alloc_wdata;

  assign s2_index = s2_item_r.carrier[LANE_CAR_W-1:0];
  assign end_minus_rd = $signed(s2_end_r) - $signed({2'b00, s2_rd_r});
  assign end_minus_size = $signed(s2_end_r) - $signed({2'b00, s2_size_r});

  // The ring keeps one word free, so used + words must stay below size.
  always_comb begin
    if (s2_size_r == '0 || s2_limit_r <= 0) fits = 1'b0;
    else if (s2_used_r < 0) fits = end_minus_rd < 0;
    else fits = s2_used_r < s2_limit_r;
    if (end_minus_size >= 0) new_wr = RING_WORD_W'(end_minus_size);
    else new_wr = RING_WORD_W'(s2_end_r);
  end

  assign alloc_now = s2_valid_r && s2_item_r.first && !s2_item_r.dropped && fits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) wr_r <= '0;
    else begin
      if (alloc_now) wr_r[s2_index] <= new_wr;
      if (HAS_UNUSED) wr_r[UNUSED_CH] <= '0;
    end
  end

  always_comb begin
    alloc_wdata            = '0;
    alloc_wdata.llr_length = 16'(s2_bytes_r);
    alloc_wdata.ring_next  = {new_wr, 3'b000};
    alloc_wdata.llr_offset = {s2_start_r, 3'b000};
  end

  sd_ram_tp #(
      .WORDS(TAB_WORDS),
      .WIDTH($bits(alloc_entry_t))
  ) u_alloc_ram (
      .i_clk  (i_clk),
      .i_wen  (alloc_now),
      .i_waddr({TAB_PAD_W'(0), s2_index, s2_seq_r[SLOT_W-1:0]}),
      .i_wdata(alloc_wdata),
      .i_wmask({$bits(alloc_entry_t) {1'b1}}),
      .i_ren  (i_tab_rd),
      .i_raddr({TAB_PAD_W'(0), i_tab_addr}),
      .o_rdata(o_alloc)
  );

  for (genvar c = 0; c < LANE_CHANNELS; c++) begin : g_wr
    assign o_llr_wr[c] = {wr_r[c], 3'b000};
  end

  // ---------------------------------------------------------------------------
  // STAGE 4: PACKING
  // ---------------------------------------------------------------------------
  logic                          s3_valid_r;
  llr_item_t                     s3_item_r;
  seq_t                          s3_seq_r;
  logic                          s3_llr6_r;
  logic                          s3_fits_r;
  logic      [BURST_WORDS_W-1:0] s3_words_r;
  logic      [  RING_WORD_W-1:0] s3_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) s3_valid_r <= 1'b0;
    else s3_valid_r <= s2_valid_r;
  end

  always_ff @(posedge i_clk) begin
    s3_item_r  <= s2_item_r;
    s3_seq_r   <= s2_seq_r;
    s3_llr6_r  <= s2_llr6_r;
    s3_fits_r  <= fits;
    s3_words_r <= s2_words_r;
    s3_start_r <= s2_start_r;
  end

  // Per-carrier input state
  logic [LANE_CHANNELS-1:0]              in_open_r;  // burst accepting items
  logic [LANE_CHANNELS-1:0]              in_keep_r;  // its LLRs are staged
  logic [LANE_CHANNELS-1:0]              in_llr6_r;
  logic [LANE_CHANNELS-1:0][ SLOT_W-1:0] in_slot_r;
  logic [LANE_CHANNELS-1:0][  NIB_W-1:0] in_nib_r;
  logic [LANE_CHANNELS-1:0][VWORD_W-1:0] in_end_r;

  logic [   LANE_CAR_W-1:0]              index;
  logic                                  first;
  logic                                  llr6;
  logic [        NIB_W-1:0]              nib;
  logic [              3:0]              nib_ofs;
  logic [      VWORD_W-1:0]              word;
  logic [      VWORD_W-1:0]              top_word;
  logic [              2:0]              nibbles;
  logic [              4:0]              nib_end;
  logic                                  room;
  logic                                  excess;
  logic                                  stop_bus;
  logic                                  start_ok;
  logic                                  write_llrs;
  logic                                  stop;
  logic [             23:0]              packed_llrs;
  logic [        WIN_W-1:0]              win_data;
  logic [        WIN_W-1:0]              win_mask;
  logic [        NIB_W-1:0]              nib_after;

  assign index = s3_item_r.carrier[LANE_CAR_W-1:0];
  assign first = s3_item_r.first;
  assign llr6 = first ? s3_llr6_r : in_llr6_r[index];
  assign nib = in_nib_r[index];
  assign nib_ofs = nib[3:0];
  assign word = nib[NIB_W-1:4];
  assign nibbles = llr6 ? {s3_item_r.count, 1'b0} : {1'b0, s3_item_r.count};
  assign nib_end = {1'b0, nib_ofs} + {2'b00, nibbles};
  assign top_word = (nib_end > 5'd16) ? word + 1'b1 : word;
  assign room = (top_word - i_out_word[index]) < VWORD_W'(SLICE_WORDS);
  assign excess = !first && ((in_end_r[index] - top_word - 1'b1) >= VWORD_W'(1 << (VWORD_W - 1)));
  assign stop_bus = !first && i_slot_dropped[index][in_slot_r[index]];
  assign start_ok = s3_fits_r && !s3_item_r.dropped && !i_desc_full[index];

  always_comb begin
    write_llrs = 1'b0;
    stop = 1'b0;
    if (s3_valid_r) begin
      if (first) begin
        write_llrs = start_ok && room && s3_item_r.count != '0;
        stop = start_ok && !room;
      end else if (in_open_r[index] && in_keep_r[index]) begin
        stop = stop_bus || s3_item_r.dropped || !room;
        write_llrs = !stop && !excess && s3_item_r.count != '0;
      end
    end
  end

  // LLR bytes or nibbles, first LLR lowest
  always_comb begin
    packed_llrs = '0;
    for (int k = 0; k < 3; k++) begin
      if (llr6) begin
        packed_llrs[8*k+:8] = {{2{s3_item_r.llr[LLR_W*k+LLR_W-1]}}, s3_item_r.llr[LLR_W*k+:LLR_W]};
      end else begin
        packed_llrs[4*k+:4] = s3_item_r.llr[LLR_W*k+:4];
      end
    end
    if (!llr6) packed_llrs[23:12] = '0;
  end

  // Two-word window at the nibble offset. The last item also writes zeros up
  // to the end of its top word, which is the burst's padding.
  always_comb begin
    logic [WIN_W-1:0] count_mask;
    logic [WIN_W-1:0] pad_mask;
    pad_mask   = '0;
    count_mask = (WIN_W'(1) << (4 * nibbles)) - 1'b1;
    win_data   = WIN_W'(packed_llrs & 24'(count_mask)) << (4 * nib_ofs);
    win_mask   = count_mask << (4 * nib_ofs);
    if (s3_item_r.last) begin
      pad_mask = (nib_end > 5'd16) ? '1 : {{AXI_DATA_W{1'b0}}, {AXI_DATA_W{1'b1}}};
      win_mask = win_mask | (pad_mask & ~((WIN_W'(1) << (4 * nib_ofs)) - 1'b1));
    end
  end

  function automatic logic [NIB_W-1:0] round_up(input logic [NIB_W-1:0] value);
    return (value[3:0] == 4'd0) ? value : {value[NIB_W-1:4] + 1'b1, 4'd0};
  endfunction

  assign nib_after = write_llrs ? nib + NIB_W'(nibbles) : nib;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_open_r <= '0;
      in_keep_r <= '0;
      in_nib_r  <= '0;
    end else if (s3_valid_r) begin
      if (first) begin
        in_open_r[index] <= !s3_item_r.last;
        in_keep_r[index] <= start_ok && room && !s3_item_r.last;
        in_nib_r[index]  <= (s3_item_r.last || stop) ? round_up(nib_after) : nib_after;
      end else if (in_open_r[index]) begin
        if (s3_item_r.last) in_open_r[index] <= 1'b0;
        if (in_keep_r[index]) begin
          if (stop || s3_item_r.last) begin
            in_keep_r[index] <= 1'b0;
            in_nib_r[index]  <= round_up(nib_after);
          end else begin
            in_nib_r[index] <= nib_after;
          end
        end
      end
    end
    if (HAS_UNUSED) begin
      in_open_r[UNUSED_CH] <= 1'b0;
      in_keep_r[UNUSED_CH] <= 1'b0;
      in_nib_r[UNUSED_CH]  <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r && first) begin
      in_llr6_r[index] <= s3_llr6_r;
      in_slot_r[index] <= s3_seq_r[SLOT_W-1:0];
      in_end_r[index]  <= word + VWORD_W'(s3_words_r);
    end
    if (HAS_UNUSED) begin
      in_llr6_r[UNUSED_CH] <= 1'b0;
      in_slot_r[UNUSED_CH] <= '0;
      in_end_r[UNUSED_CH]  <= '0;
    end
  end

  for (genvar c = 0; c < LANE_CHANNELS; c++) begin : g_done
    assign o_done_word[c] = in_nib_r[c][NIB_W-1:4];
  end

  // Staging words: the window's low word goes to the bank of its parity
  logic [SLICE_W-1:0] word_lo;
  logic [SLICE_W-1:0] word_hi;
  logic [AXI_DATA_W-1:0] even_data;
  logic [AXI_DATA_W-1:0] even_mask;
  logic [AXI_DATA_W-1:0] odd_data;
  logic [AXI_DATA_W-1:0] odd_mask;
  logic [SLICE_W-2:0] even_addr;
  logic [SLICE_W-2:0] odd_addr;

  assign word_lo = word[SLICE_W-1:0];
  assign word_hi = word_lo + 1'b1;

  always_comb begin
    if (!word_lo[0]) begin
      even_data = win_data[0+:AXI_DATA_W];
      even_mask = win_mask[0+:AXI_DATA_W];
      even_addr = word_lo[SLICE_W-1:1];
      odd_data  = win_data[AXI_DATA_W+:AXI_DATA_W];
      odd_mask  = win_mask[AXI_DATA_W+:AXI_DATA_W];
      odd_addr  = word_hi[SLICE_W-1:1];
    end else begin
      odd_data  = win_data[0+:AXI_DATA_W];
      odd_mask  = win_mask[0+:AXI_DATA_W];
      odd_addr  = word_lo[SLICE_W-1:1];
      even_data = win_data[AXI_DATA_W+:AXI_DATA_W];
      even_mask = win_mask[AXI_DATA_W+:AXI_DATA_W];
      even_addr = word_hi[SLICE_W-1:1];
    end
  end

  logic                  rd_odd_d1_r;
  logic                  rd_odd_d2_r;
  logic [AXI_DATA_W-1:0] even_rdata;
  logic [AXI_DATA_W-1:0] odd_rdata;

  sd_ram_tp #(
      .WORDS(BANK_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_stage_even (
      .i_clk  (i_clk),
      .i_wen  (write_llrs && even_mask != '0),
      .i_waddr({index, even_addr}),
      .i_wdata(even_data),
      .i_wmask(even_mask),
      .i_ren  (i_rd_en && !i_rd_word[0]),
      .i_raddr({i_rd_carrier, i_rd_word[SLICE_W-1:1]}),
      .o_rdata(even_rdata)
  );

  sd_ram_tp #(
      .WORDS(BANK_WORDS),
      .WIDTH(AXI_DATA_W)
  ) u_stage_odd (
      .i_clk  (i_clk),
      .i_wen  (write_llrs && odd_mask != '0),
      .i_waddr({index, odd_addr}),
      .i_wdata(odd_data),
      .i_wmask(odd_mask),
      .i_ren  (i_rd_en && i_rd_word[0]),
      .i_raddr({i_rd_carrier, i_rd_word[SLICE_W-1:1]}),
      .o_rdata(odd_rdata)
  );

  always_ff @(posedge i_clk) begin
    rd_odd_d1_r <= i_rd_word[0];
    rd_odd_d2_r <= rd_odd_d1_r;
  end

  assign o_rd_data = rd_odd_d2_r ? odd_rdata : even_rdata;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    o_desc             = '0;
    o_desc.valid       = s3_valid_r && first && start_ok;
    o_desc.carrier     = s3_item_r.carrier;
    o_desc.desc.slot   = s3_seq_r[SLOT_W-1:0];
    o_desc.desc.seq    = s3_seq_r;
    o_desc.desc.start  = word;
    o_desc.desc.words  = s3_words_r;
    o_desc.desc.offset = s3_start_r;

    o_hdr_note         = '0;
    o_hdr_note.valid   = s3_valid_r && first;
    o_hdr_note.carrier = s3_item_r.carrier;
    o_hdr_note.slot    = s3_seq_r[SLOT_W-1:0];
    o_hdr_note.alloc   = s3_fits_r && !s3_item_r.dropped;

    // A burst that never reaches staging ends here
    o_outcome          = '0;
    o_outcome.valid    = s3_valid_r && first && !start_ok;
    o_outcome.carrier  = s3_item_r.carrier;
    o_outcome.seq      = s3_seq_r;
    o_outcome.status   = STATUS_DROPPED;
    if (s3_item_r.dropped) o_outcome.reason = REASON_RING_OVERFLOW;
    else if (!s3_fits_r) o_outcome.reason = REASON_LLR_SPACE;
    else o_outcome.reason = REASON_LLR_OVERFLOW;

    o_drop         = '0;
    o_drop.valid   = s3_valid_r && stop && !stop_bus;
    o_drop.carrier = s3_item_r.carrier;
    o_drop.slot    = first ? s3_seq_r[SLOT_W-1:0] : in_slot_r[index];
    o_drop.reason  = s3_item_r.dropped ? REASON_RING_OVERFLOW : REASON_LLR_OVERFLOW;
  end

  assign o_idle = !s1_valid_r && !s2_valid_r && !s3_valid_r && in_open_r == '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_lane_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_llr.valid |-> lane_of(
      i_llr.carrier
  ) == 1'(LANE));
  a_item_in_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && !first) |-> in_open_r[index]);
  a_header_not_inside_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && first) |-> !in_open_r[index]);
  a_no_llrs_beyond_allocation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && !first && in_keep_r[index] && !stop && s3_item_r.count != '0) |-> !excess);
  a_last_fills_allocation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s3_valid_r && in_keep_r[index] && !first && !stop && s3_item_r.last)
      |-> round_up(
      nib_after
  ) == {in_end_r[index], 4'd0});
  // The allocation reads wr in stage 2 and writes it in stage 3.
  a_allocations_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_item_r.first && s2_valid_r && s2_item_r.first)
      |-> s1_item_r.carrier != s2_item_r.carrier);
  a_no_unused_carrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr.valid |-> i_llr.carrier != carrier_t'(UNUSED_CARRIER));
  a_allocation_inside_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_now |-> (s2_start_r < s2_size_r && new_wr < s2_size_r));
  // The one-stage count of stage 1 takes no wrap of the payload length.
  a_payload_after_uw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_llr.valid && i_llr.first && !i_llr.dropped)
      |-> 32'(i_hdr.desc.length_m1) + 1 >= 32'(uw_symbols(
      i_hdr.desc.uw_length
  )));
  a_dropped_item_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_llr.valid && i_llr.dropped) |-> (i_llr.last && i_llr.count == '0));
`endif

endmodule
