// Tuner block collection: ping-pong sample buffer, opening marks and ready queue.
module sd_tune_collect
  import sd_pkg::*;
  import sd_tune_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  chan_item_t                     i_chan,
    input  logic       [LANE_CHANNELS-1:0] i_take_en,
    // Opening request
    input  logic                           i_open_valid,
    input  logic       [    LANE_CH_W-1:0] i_open_channel,
    input  logic                           i_open_cold,
    input  logic       [      DECIM_W-1:0] i_open_decim,
    input  logic       [  OPEN_LATE_W-1:0] i_open_late,
    // Ready queue
    input  logic                           i_pop,
    output logic                           o_ready_valid,
    output logic       [    LANE_CH_W-1:0] o_ready_channel,
    output logic                           o_ready_half,
    output logic                           o_ready_init,
    // Block read
    input  logic                           i_read_start,
    input  logic       [    LANE_CH_W-1:0] i_read_channel,
    input  logic                           i_read_half,
    output logic                           o_sample_valid,
    output logic       [      BLOCK_W-1:0] o_sample_index,
    output logic                           o_sample_flag,
    output cplx_t                          o_sample_data
);

  localparam int unsigned BUF_WORDS = LANE_CHANNELS * BLOCK;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_WORDS);
  localparam int unsigned BUF_W = $bits(cplx_t) + 1;
  localparam int unsigned READY_PTR_W = $clog2(READY_DEPTH);

  typedef struct packed {
    logic [LANE_CH_W-1:0] channel;
    logic half;
    logic init;
  } ready_t;

  // ---------------------------------------------------------------------------
  // WRITE SIDE
  // ---------------------------------------------------------------------------
  logic [LANE_CHANNELS-1:0][BLOCK_W-1:0] wr_index_r;
  logic [LANE_CHANNELS-1:0][BLOCK_W-1:0] wr_index_nxt;
  logic [LANE_CHANNELS-1:0] wr_half_r;
  logic [LANE_CHANNELS-1:0] wr_half_nxt;
  logic [LANE_CHANNELS-1:0] mark_r;
  logic [LANE_CHANNELS-1:0] mark_nxt;
  logic [LANE_CHANNELS-1:0] mark_cold_r;
  logic [LANE_CHANNELS-1:0] mark_cold_nxt;
  logic [LANE_CHANNELS-1:0] block_init_r;
  logic [LANE_CHANNELS-1:0] block_init_nxt;
  logic [LANE_CHANNELS-1:0][1:0] busy_r;  // half holds a block not yet read
  logic [LANE_CHANNELS-1:0][1:0] busy_nxt;

  // ---------------------------------------------------------------------------
  // MARK TIMING
  // ---------------------------------------------------------------------------
  // A request waits until the channel delivers samples of the opening instant.
  // The samples of a cold carrier before that instant are not taken, so the
  // marked sample is still the first one of its new state. A request that
  // came after its opening instant waits that many clocks less.
  logic [LANE_CHANNELS-1:0] wait_r;
  logic [LANE_CHANNELS-1:0] wait_cold_r;
  logic [LANE_CHANNELS-1:0][MARK_WAIT_W-1:0] wait_count_r;
  logic [LANE_CHANNELS-1:0] arm;
  logic [MARK_WAIT_W-1:0] wait_load;

  assign wait_load = MARK_WAIT_W'(int'(CHAN_DELAY) + MARK_OFFSET[i_open_decim]
      + int'(CHAN_SLOT[i_open_channel]) - 1 - int'(i_open_late));

  always_comb begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      arm[c] = wait_r[c] && (wait_count_r[c] == MARK_WAIT_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      wait_cold_r <= '0;
      wait_count_r <= '0;
    end else begin
      for (int c = 0; c < LANE_CHANNELS; c++) begin
        if (i_open_valid && i_open_channel == LANE_CH_W'(c)) begin
          wait_r[c] <= 1'b1;
          wait_cold_r[c] <= i_open_cold;
          wait_count_r[c] <= wait_load;
        end else if (wait_r[c]) begin
          wait_count_r[c] <= wait_count_r[c] - 1'b1;
          if (arm[c]) wait_r[c] <= 1'b0;
        end
      end
    end
  end

  logic take;
  logic [LANE_CH_W-1:0] take_ch;
  logic take_half;
  logic [BLOCK_W-1:0] take_index;
  logic take_flag;
  logic block_done;
  ready_t push_entry;

  assign take_ch = i_chan.channel;
  assign take = i_chan.valid && i_take_en[take_ch] && !(wait_r[take_ch] && wait_cold_r[take_ch]);
  assign take_half = wr_half_r[take_ch];
  assign take_index = wr_index_r[take_ch];
  assign take_flag = mark_r[take_ch];
  assign block_done = take && (take_index == BLOCK_W'(BLOCK - 1));

  always_comb begin
    push_entry.channel = take_ch;
    push_entry.half = take_half;
    push_entry.init = block_init_r[take_ch];
  end

  logic read_done;
  logic [LANE_CH_W-1:0] rd_ch_r;
  logic rd_half_r;

  always_comb begin
    wr_index_nxt = wr_index_r;
    wr_half_nxt = wr_half_r;
    mark_nxt = mark_r;
    mark_cold_nxt = mark_cold_r;
    block_init_nxt = block_init_r;
    busy_nxt = busy_r;

    // Sample taken
    if (take) begin
      wr_index_nxt[take_ch] = take_index + 1'b1;
      mark_nxt[take_ch] = 1'b0;
      if (take_index == '0) begin
        block_init_nxt[take_ch] = mark_r[take_ch] && mark_cold_r[take_ch];
      end
      if (block_done) begin
        wr_half_nxt[take_ch] = !take_half;
        busy_nxt[take_ch][take_half] = 1'b1;
      end
    end

    // Block read out
    if (read_done) begin
      busy_nxt[rd_ch_r][rd_half_r] = 1'b0;
    end

    // A sample in the clock of arming belongs before the mark. A cold request
    // drops the partial block, so the marked sample starts a block.
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      if (arm[c]) begin
        mark_nxt[c] = 1'b1;
        mark_cold_nxt[c] = wait_cold_r[c];
        if (wait_cold_r[c]) begin
          wr_index_nxt[c] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_index_r <= '0;
      wr_half_r <= '0;
      mark_r <= '0;
      mark_cold_r <= '0;
      block_init_r <= '0;
      busy_r <= '0;
    end else begin
      wr_index_r <= wr_index_nxt;
      wr_half_r <= wr_half_nxt;
      mark_r <= mark_nxt;
      mark_cold_r <= mark_cold_nxt;
      block_init_r <= block_init_nxt;
      busy_r <= busy_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // PING-PONG BUFFER
  // ---------------------------------------------------------------------------
  logic [1:0] buf_wen;
  logic [1:0] buf_ren;
  logic [1:0][BUF_W-1:0] buf_rdata;
  logic [BUF_ADDR_W-1:0] buf_waddr;
  logic [BUF_ADDR_W-1:0] buf_raddr;
  logic [BUF_W-1:0] buf_wdata;

  assign buf_waddr = {take_ch, take_index};
  assign buf_wdata = {take_flag, i_chan.data};

  for (genvar half = 0; half < 2; half++) begin : g_half
    assign buf_wen[half] = take && (take_half == 1'(half));

    sd_ram_tp #(
        .WORDS(BUF_WORDS),
        .WIDTH(BUF_W)
    ) u_buf (
        .i_clk  (i_clk),
        .i_wen  (buf_wen[half]),
        .i_waddr(buf_waddr),
        .i_wdata(buf_wdata),
        .i_wmask({BUF_W{1'b1}}),
        .i_ren  (buf_ren[half]),
        .i_raddr(buf_raddr),
        .o_rdata(buf_rdata[half])
    );
  end

  // ---------------------------------------------------------------------------
  // READY QUEUE
  // ---------------------------------------------------------------------------
  ready_t [READY_DEPTH-1:0] ready_mem_r;
  logic [READY_PTR_W-1:0] ready_wr_r;
  logic [READY_PTR_W-1:0] ready_rd_r;
  logic [READY_PTR_W:0] ready_count_r;
  logic pop;

  assign pop = i_pop && (ready_count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_wr_r <= '0;
      ready_rd_r <= '0;
      ready_count_r <= '0;
    end else begin
      if (block_done) ready_wr_r <= ready_wr_r + 1'b1;
      if (pop) ready_rd_r <= ready_rd_r + 1'b1;
      ready_count_r <= ready_count_r + (READY_PTR_W + 1)'(block_done) - (READY_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (block_done) ready_mem_r[ready_wr_r] <= push_entry;
  end

  assign o_ready_valid = ready_count_r != '0;
  assign o_ready_channel = ready_mem_r[ready_rd_r].channel;
  assign o_ready_half = ready_mem_r[ready_rd_r].half;
  assign o_ready_init = ready_mem_r[ready_rd_r].init;

  // ---------------------------------------------------------------------------
  // BLOCK READ
  // ---------------------------------------------------------------------------
  logic rd_active_r;
  logic [BLOCK_W-1:0] rd_index_r;
  logic [1:0] rd_valid_r;
  logic [1:0][BLOCK_W-1:0] rd_pipe_index_r;
  logic [1:0] rd_pipe_half_r;

  assign read_done  = rd_active_r && (rd_index_r == BLOCK_W'(BLOCK - 1));
  assign buf_raddr  = {rd_ch_r, rd_index_r};
  assign buf_ren[0] = rd_active_r && !rd_half_r;
  assign buf_ren[1] = rd_active_r && rd_half_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_index_r  <= '0;
      rd_valid_r  <= '0;
    end else begin
      if (i_read_start) begin
        rd_active_r <= 1'b1;
        rd_index_r  <= '0;
      end else if (read_done) begin
        rd_active_r <= 1'b0;
      end else if (rd_active_r) begin
        rd_index_r <= rd_index_r + 1'b1;
      end
      rd_valid_r <= {rd_valid_r[0], rd_active_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_start) begin
      rd_ch_r   <= i_read_channel;
      rd_half_r <= i_read_half;
    end
  end

  // The read index and half stand still between reads, so the pipeline
  // loads in every clock.
  always_ff @(posedge i_clk) begin
    rd_pipe_index_r <= {rd_pipe_index_r[0], rd_index_r};
    rd_pipe_half_r  <= {rd_pipe_half_r[0], rd_half_r};
  end

  assign o_sample_valid = rd_valid_r[1];
  assign o_sample_index = rd_pipe_index_r[1];
  assign o_sample_flag  = buf_rdata[rd_pipe_half_r[1]][BUF_W-1];
  assign o_sample_data  = buf_rdata[rd_pipe_half_r[1]][BUF_W-2:0];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A word of a half is never written before its block's read has passed it
  a_no_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> !busy_r[take_ch][take_half] || (rd_active_r && rd_ch_r == take_ch
      && rd_half_r == take_half && rd_index_r > take_index))
  else $error("tune buffer overrun: channel %0d half %0d", take_ch, take_half);

  a_one_request_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> !wait_r[i_open_channel] && !mark_r[i_open_channel]);

  // the shortest wait still covers the latest request
  a_late_within_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_open_valid |-> int'(CHAN_DELAY) + MARK_OFFSET[i_open_decim]
      + int'(CHAN_SLOT[i_open_channel]) - 1 - int'(i_open_late) >= 1);

  a_ready_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_done |-> (ready_count_r < (READY_PTR_W + 1)'(READY_DEPTH)) || pop);

  a_read_of_ready_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_start |-> busy_r[i_read_channel][i_read_half]);

  a_read_not_overlapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_start |-> !rd_active_r || read_done);
`endif

endmodule
