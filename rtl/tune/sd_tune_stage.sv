// Tuner halfband stage: working delay lines, swap buffer and state RAM.
module sd_tune_stage
  import sd_pkg::*;
  import sd_tune_pkg::*;
#(
    parameter int unsigned WINDOW = 10,  // first clock of the block's window
    parameter bit LINE_ONLY = 1'b0,  // issue from the line, not the incoming sample
    parameter int unsigned ISSUE_PHASE = 0,  // issue clock of a line-only stage
    parameter bit OWN_PARITY = 1'b0  // input parity kept in the state
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic        [BLOCK_W-1:0] i_phase,
    input  stage_plan_t               i_plan,
    input  logic                      i_in_valid,
    input  logic                      i_in_odd,
    input  sample_tag_t               i_in_tag,
    input  hb_entry_t                 i_in_entry,
    output logic                      o_req,
    output sample_tag_t               o_tag,
    output hb_window_t                o_window
);

  localparam logic [BLOCK_W-1:0] PLAN_PHASE = BLOCK_W'((WINDOW - 2) % BLOCK);
  localparam int unsigned PARITY_ENTRY = STATE_ENTRIES - 1;

  logic [BLOCK_W-1:0] rp;  // clock within this stage's slot

  assign rp = i_phase - PLAN_PHASE;

  // ---------------------------------------------------------------------------
  // SLOT PLANS AND OWNERS
  // ---------------------------------------------------------------------------
  // load_r: block whose state is read in this slot. win_r: block whose window
  // starts after clock 1. store_*: block whose state goes back to the RAM.
  stage_plan_t load_r;
  logic load_cont_r;
  logic load_read_r;
  stage_plan_t win_r;
  logic win_cont_r;
  logic store_valid_r;
  logic [LANE_CH_W-1:0] store_ch_r;
  logic work_owner_valid_r;
  logic [LANE_CH_W-1:0] work_owner_r;
  logic swap_owner_valid_r;
  logic [LANE_CH_W-1:0] swap_owner_r;

  logic swap;
  logic swap_after_valid;
  logic [LANE_CH_W-1:0] swap_after_ch;
  logic cont_new;
  logic reuse_new;
  logic read_new;

  assign swap = (rp == 3'd1) && !win_cont_r && (win_r.valid || work_owner_valid_r);

  // Owner of the swap buffer after this slot's swap
  assign swap_after_valid = swap ? work_owner_valid_r : swap_owner_valid_r;
  assign swap_after_ch = swap ? work_owner_r : swap_owner_r;

  // A block continues in the working set when the previous slot ran the same
  // carrier, and takes the swap buffer back when it was swapped out one slot
  // earlier. In both cases the RAM copy is stale and is not read.
  assign cont_new = load_r.valid && win_r.valid && !load_r.init && (load_r.channel == win_r.channel);
  assign reuse_new = load_r.valid && !load_r.init && !cont_new && swap_after_valid
      && (swap_after_ch == load_r.channel);
  assign read_new = load_r.valid && !load_r.init && !cont_new && !reuse_new;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r.valid <= 1'b0;
      load_cont_r <= 1'b0;
      load_read_r <= 1'b0;
      win_r.valid <= 1'b0;
      win_cont_r <= 1'b0;
      store_valid_r <= 1'b0;
      work_owner_valid_r <= 1'b0;
      swap_owner_valid_r <= 1'b0;
    end else begin
      if (rp == 3'd0) begin
        load_r.valid <= i_plan.valid;
        win_r.valid  <= load_r.valid;
        win_cont_r   <= load_cont_r;
      end
      if (rp == 3'd1) begin
        load_cont_r   <= cont_new;
        load_read_r   <= read_new;
        store_valid_r <= swap && work_owner_valid_r;
        if (swap) begin
          swap_owner_valid_r <= work_owner_valid_r;
          work_owner_valid_r <= win_r.valid;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rp == 3'd0 && i_plan.valid) begin
      load_r.init <= i_plan.init;
      load_r.channel <= i_plan.channel;
    end
    if (rp == 3'd0 && load_r.valid) begin
      win_r.init <= load_r.init;
      win_r.channel <= load_r.channel;
    end
    if (rp == 3'd1 && swap) begin
      store_ch_r   <= work_owner_r;
      swap_owner_r <= work_owner_r;
      work_owner_r <= win_r.channel;
    end
  end

  // ---------------------------------------------------------------------------
  // WORKING LINES
  // ---------------------------------------------------------------------------
  hb_entry_t [ODD_TAPS-1:0] odd_r;
  hb_entry_t [EVEN_TAPS-1:0] even_r;
  logic parity_r;
  hb_entry_t [ODD_TAPS-1:0] odd_shift;
  hb_entry_t [EVEN_TAPS-1:0] even_shift;
  logic parity_shift;
  logic in_odd;

  assign in_odd = OWN_PARITY ? parity_r : i_in_odd;

  always_comb begin
    odd_shift = odd_r;
    even_shift = even_r;
    parity_shift = parity_r;
    if (i_in_valid) begin
      if (OWN_PARITY) parity_shift = !parity_r;
      if (in_odd) odd_shift = {odd_r[ODD_TAPS-2:0], i_in_entry};
      else even_shift = {even_r[EVEN_TAPS-2:0], i_in_entry};
    end
  end

  // State as RAM entries: O[0..6], E[0..3], parity
  hb_entry_t [STATE_ENTRIES-1:0] work_state;
  hb_entry_t [STATE_ENTRIES-1:0] swap_r;

  always_comb begin
    for (int i = 0; i < ODD_TAPS - 1; i++) work_state[i] = odd_shift[i];
    for (int i = 0; i < EVEN_TAPS; i++) work_state[ODD_TAPS-1+i] = even_shift[i];
    work_state[PARITY_ENTRY] = '{flag: OWN_PARITY ? parity_shift : 1'b0, default: '0};
  end

  logic win_enter;

  assign win_enter = swap && win_r.valid;

  always_ff @(posedge i_clk) begin
    if (win_enter) begin
      for (int i = 0; i < ODD_TAPS - 1; i++) begin
        odd_r[i] <= win_r.init ? '0 : swap_r[i];
      end
      for (int i = 0; i < EVEN_TAPS; i++) begin
        even_r[i] <= win_r.init ? '0 : swap_r[ODD_TAPS-1+i];
      end
      odd_r[ODD_TAPS-1] <= '0;
      parity_r <= win_r.init ? 1'b0 : swap_r[PARITY_ENTRY].flag;
    end else if (i_in_valid) begin
      odd_r <= odd_shift;
      even_r <= even_shift;
      parity_r <= parity_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // STATE RAM
  // ---------------------------------------------------------------------------
  localparam int unsigned STATE_WORDS_RAM = LANE_CHANNELS * BLOCK;

  logic ram_ren;
  logic ram_wen;
  logic [STATE_ADDR_W-1:0] ram_raddr;
  logic [STATE_ADDR_W-1:0] ram_waddr;
  logic [STATE_WORD_W-1:0] ram_wdata;
  logic [STATE_WORD_W-1:0] ram_rdata;
  logic [BLOCK_W-1:0] read_word;
  logic [BLOCK_W-1:0] store_word;
  logic [1:0] land_valid_r;
  logic [BLOCK_W-1:0] land_word;

  // Reads in clocks 1..6 land in clocks 3..7 and 0, after the store of the
  // same word in clocks 2..7, and before the next swap.
  assign read_word = rp - 3'd1;
  assign land_word = rp - 3'd3;
  assign ram_ren = (rp == 3'd1) ? read_new : (load_read_r && rp >= 3'd2 && rp <= 3'd6);
  assign ram_raddr = {load_r.channel, read_word};

  assign store_word = rp - 3'd2;
  assign ram_wen = store_valid_r && (rp >= 3'd2);
  assign ram_waddr = {store_ch_r, store_word};
  assign ram_wdata = {swap_r[2*store_word+1], swap_r[2*store_word]};

  sd_ram_tp #(
      .WORDS(STATE_WORDS_RAM),
      .WIDTH(STATE_WORD_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_wen  (ram_wen),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask({STATE_WORD_W{1'b1}}),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      land_valid_r <= '0;
    end else begin
      land_valid_r <= {land_valid_r[0], ram_ren};
    end
  end

  // Swap buffer: takes the working set at the swap, RAM words as they land
  always_ff @(posedge i_clk) begin
    if (swap) begin
      swap_r <= work_state;
    end else if (land_valid_r[1]) begin
      swap_r[2*land_word]   <= ram_rdata[HB_ENTRY_W-1:0];
      swap_r[2*land_word+1] <= ram_rdata[STATE_WORD_W-1:HB_ENTRY_W];
    end
  end

  // ---------------------------------------------------------------------------
  // ISSUE
  // ---------------------------------------------------------------------------
  sample_tag_t in_tag_out;

  always_comb begin
    in_tag_out = i_in_tag;
    in_tag_out.index = i_in_tag.index >> 1;
  end

  if (LINE_ONLY) begin : g_line
    logic issue_now;
    logic pending_r;
    sample_tag_t pending_tag_r;

    assign issue_now = pending_r && (i_phase == BLOCK_W'(ISSUE_PHASE));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pending_r <= 1'b0;
      end else if (i_in_valid && in_odd) begin
        pending_r <= 1'b1;
      end else if (issue_now) begin
        pending_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_in_valid && in_odd) pending_tag_r <= in_tag_out;
    end

    always_comb begin
      for (int i = 0; i < 4; i++) begin
        o_window.newer[i] = odd_r[i];
        o_window.older[i] = odd_r[ODD_TAPS-1-i];
      end
      o_window.centre = even_r[EVEN_TAPS-1];
      o_window.flag   = even_r[EVEN_TAPS-1].flag || odd_r[3].flag;
    end

    assign o_req = issue_now;
    assign o_tag = pending_tag_r;
  end else begin : g_bypass
    always_comb begin
      o_window.newer[0] = i_in_entry;
      o_window.older[0] = odd_r[ODD_TAPS-2];
      for (int i = 1; i < 4; i++) begin
        o_window.newer[i] = odd_r[i-1];
        o_window.older[i] = odd_r[ODD_TAPS-2-i];
      end
      o_window.centre = even_r[EVEN_TAPS-1];
      o_window.flag   = even_r[EVEN_TAPS-1].flag || odd_r[2].flag;
    end

    assign o_req = i_in_valid && in_odd;
    assign o_tag = in_tag_out;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // State load and store finish inside the slot
  a_load_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rp == 3'd1) |-> !land_valid_r[1]);

  a_store_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_wen |-> !(ram_ren && ram_raddr == ram_waddr));

  // Inputs arrive only inside the window of a block that uses the stage
  a_input_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> work_owner_valid_r);

  // A line-only stage has issued before its next odd input
  if (LINE_ONLY) begin : g_line_check
    a_issue_before_next :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_in_valid && in_odd) |-> !g_line.pending_r);
  end
`endif

endmodule
