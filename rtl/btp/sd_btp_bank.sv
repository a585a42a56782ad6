// Plan banks, segment tables and carrier settings, with the register window.
module sd_btp_bank
  import sd_pkg::*;
  import sd_btp_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_shadow,
    input  logic                                              i_lock,
    input  win_req_t                                          i_win,
    output win_rsp_t                                          o_win,
    // engine read port
    input  logic                                              i_rd_en,
    input  logic                                              i_rd_bank,
    input  logic          [   ENTRY_W-1:0]                    i_rd_entry,
    output stored_entry_t [           1:0]                    o_rd_data,
    output logic                                              o_port_busy,
    output segment_t      [           1:0][PLAN_CARRIERS-1:0] o_seg,
    output logic          [           1:0][PLAN_CARRIERS-1:0] o_enable,
    // engine settings read, word 0 in the request clock and word 1 after it
    input  logic                                              i_cfg_rd,
    input  logic                                              i_cfg_bank,
    input  carrier_t                                          i_cfg_carrier,
    output logic          [CFG_WORD_W-1:0]                    o_cfg_data
);

  localparam int unsigned HIGH_W = STORED_W - APB_DATA_W;
  localparam int unsigned READ_DELAY = 2;
  localparam int unsigned CFG_WORDS = 2 * NUM_CARRIERS * 2;
  localparam int unsigned CFG_ADDR_W = $clog2(CFG_WORDS);

  typedef enum logic [1:0] {
    AREA_NONE = 2'd0,
    AREA_CFG  = 2'd1,
    AREA_SEG  = 2'd2,
    AREA_PLAN = 2'd3
  } area_t;

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  logic [APB_ADDR_W-1:2] byte_addr;  // bits 1:0 are zero
  area_t area;
  logic [2:0] cfg_word;
  carrier_t cfg_carrier;
  carrier_t seg_carrier;
  logic [ENTRY_W-1:0] plan_entry;
  logic plan_high;

  assign byte_addr = i_win.addr;
  assign cfg_word = byte_addr[4:2];
  assign cfg_carrier = byte_addr[8:5];
  assign seg_carrier = byte_addr[5:2];
  assign plan_entry = byte_addr[12:3];
  assign plan_high = byte_addr[2];

  always_comb begin
    if (byte_addr[15:9] == 7'h04) begin
      area = AREA_CFG;
    end else if (byte_addr[15:6] == 10'h030) begin
      area = AREA_SEG;
    end else if (byte_addr[15:13] == 3'b001) begin
      area = AREA_PLAN;
    end else begin
      area = AREA_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOW CONTROL
  // ---------------------------------------------------------------------------
  logic accept;
  logic refuse;
  logic reading_r;
  logic [READ_DELAY-1:0] read_pipe_r;
  logic ack_r;
  logic err_r;
  logic [APB_DATA_W-1:0] rdata_r;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic write_cfg;
  logic write_seg;
  logic plan_en;
  logic plan_we;
  logic cfg_en;  // settings word held in the RAM
  logic ram_read;
  logic second_r;  // engine reads settings word 1

  assign accept = i_win.req && !reading_r && !ack_r && !second_r;
  assign refuse = (area == AREA_NONE) || (i_win.write && i_lock);
  assign write_cfg = accept && !refuse && i_win.write && area == AREA_CFG;
  assign write_seg = accept && !refuse && i_win.write && area == AREA_SEG;
  assign plan_en = accept && !refuse && area == AREA_PLAN;
  assign plan_we = plan_en && i_win.write;
  assign cfg_en = accept && !refuse && area == AREA_CFG && cfg_word <= CFG_WORD_LAST;
  assign ram_read = (plan_en || cfg_en) && !i_win.write;
  assign o_port_busy = plan_en || cfg_en || second_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      read_pipe_r <= '0;
      ack_r <= 1'b0;
      err_r <= 1'b0;
      second_r <= 1'b0;
    end else begin
      read_pipe_r <= {read_pipe_r[READ_DELAY-2:0], ram_read};
      if (ram_read) begin
        reading_r <= 1'b1;
      end else if (read_pipe_r[READ_DELAY-1]) begin
        reading_r <= 1'b0;
      end
      ack_r <= (accept && !ram_read) || read_pipe_r[READ_DELAY-1];
      err_r <= accept && refuse;
      second_r <= i_cfg_rd;
    end
  end

  // ---------------------------------------------------------------------------
  // SEGMENT AND ENABLE FLOPS
  // ---------------------------------------------------------------------------
  segment_t [1:0][PLAN_CARRIERS-1:0] seg_r;
  logic [1:0][PLAN_CARRIERS-1:0] enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r <= '0;
      enable_r <= '0;
    end else begin
      if (write_seg) begin
        seg_r[i_shadow][plan_slot(seg_carrier)] <= i_win.wdata[$bits(segment_t)-1:0];
      end
      if (write_cfg && cfg_word == 3'd0) begin
        enable_r[i_shadow][plan_slot(cfg_carrier)] <= i_win.wdata[0];
      end
    end
  end

  assign o_seg = seg_r;
  assign o_enable = enable_r;

  // register read mux
  always_comb begin
    reg_rdata = '0;
    if (area == AREA_SEG) begin
      reg_rdata = APB_DATA_W'(seg_r[i_shadow][plan_slot(seg_carrier)]);
    end
  end

  // ---------------------------------------------------------------------------
  // SETTINGS RAM
  // ---------------------------------------------------------------------------
  // Two words per carrier and bank. A word reads as 0 until its first write,
  // which then fills the rest of it with zeros, so the settings read 0 after
  // reset although the RAM is not cleared.
  logic [1:0][NUM_CARRIERS-1:0][1:0] written_r;
  logic cfg_ram_en;
  logic cfg_ram_we;
  logic [CFG_ADDR_W-1:0] cfg_addr;
  logic [CFG_WORD_W-1:0] cfg_wdata;
  logic [CFG_WORD_W-1:0] cfg_wmask;
  logic [CFG_WORD_W-1:0] cfg_field;
  logic [CFG_WORD_W-1:0] cfg_rdata;
  logic cfg_word_sel;
  logic bank_second_r;
  carrier_t carrier_second_r;
  logic [READ_DELAY:1] known_pipe_r;

  // field of each window word inside its RAM word
  always_comb begin
    cfg_word_sel = 1'b1;
    cfg_field = '0;
    case (cfg_word)
      3'd0: cfg_field[CFG_MODE_LSB+:4] = '1;
      3'd1: begin
        cfg_word_sel = 1'b0;
        cfg_field[CFG_NCO_LSB+:NCO_W] = '1;
      end
      3'd2: begin
        cfg_word_sel = 1'b0;
        cfg_field[CFG_PERIOD_LSB+:PERIOD_W] = '1;
      end
      3'd3: cfg_field[CFG_INC_LSB+:SYM_INC_W] = '1;
      3'd4: cfg_field[CFG_GAINS_LSB+:16] = '1;
      default: cfg_field[CFG_TAN_LSB+:WIN_TAN_W] = '1;
    endcase
  end

  always_comb begin
    logic [APB_DATA_W-1:0] value;
    value = (cfg_word == 3'd0) ? {28'd0, i_win.wdata[4:1]} : i_win.wdata;
    cfg_wdata = '0;
    case (cfg_word)
      3'd0: cfg_wdata[CFG_MODE_LSB+:4] = value[3:0];
      3'd1: cfg_wdata[CFG_NCO_LSB+:NCO_W] = value;
      3'd2: cfg_wdata[CFG_PERIOD_LSB+:PERIOD_W] = value;
      3'd3: cfg_wdata[CFG_INC_LSB+:SYM_INC_W] = value[SYM_INC_W-1:0];
      3'd4: cfg_wdata[CFG_GAINS_LSB+:16] = value[15:0];
      default: cfg_wdata[CFG_TAN_LSB+:WIN_TAN_W] = value[WIN_TAN_W-1:0];
    endcase
  end

  // port: window first, then the engine's second word, then its first
  always_comb begin
    cfg_ram_en = 1'b0;
    cfg_ram_we = 1'b0;
    cfg_wmask  = '0;
    cfg_addr   = {i_cfg_bank, i_cfg_carrier, 1'b0};
    if (cfg_en) begin
      cfg_ram_en = 1'b1;
      cfg_ram_we = i_win.write;
      cfg_addr   = {i_shadow, cfg_carrier, cfg_word_sel};
      cfg_wmask  = written_r[i_shadow][cfg_carrier][cfg_word_sel] ? cfg_field : '1;
    end else if (second_r) begin
      cfg_ram_en = 1'b1;
      cfg_addr   = {bank_second_r, carrier_second_r, 1'b1};
    end else if (i_cfg_rd) begin
      cfg_ram_en = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (cfg_en && i_win.write) begin
      written_r[i_shadow][cfg_carrier][cfg_word_sel] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cfg_rd) begin
      bank_second_r <= i_cfg_bank;
      carrier_second_r <= i_cfg_carrier;
    end
    known_pipe_r <= {
      known_pipe_r[READ_DELAY-1:1],
      written_r[cfg_addr[CFG_ADDR_W-1]][cfg_addr[CFG_ADDR_W-2:1]][cfg_addr[0]]
    };
  end

  sd_ram_sp #(
      .WORDS(CFG_WORDS),
      .WIDTH(CFG_WORD_W)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_en   (cfg_ram_en),
      .i_we   (cfg_ram_we),
      .i_addr (cfg_addr),
      .i_wdata(cfg_wdata),
      .i_wmask(cfg_wmask),
      .o_rdata(cfg_rdata)
  );

  assign o_cfg_data = known_pipe_r[READ_DELAY] ? cfg_rdata : '0;

  // ---------------------------------------------------------------------------
  // PLAN RAMS
  // ---------------------------------------------------------------------------
  logic plan_high_r;
  logic read_bank_r;

  for (genvar b = 0; b < 2; b++) begin : g_plan
    logic en;
    logic we;
    logic [ENTRY_W-1:0] addr;
    logic [STORED_W-1:0] wmask;

    always_comb begin
      en = 1'b0;
      we = 1'b0;
      addr = i_rd_entry;
      wmask = '0;
      if (plan_en && i_shadow == 1'(b)) begin
        en = 1'b1;
        we = plan_we;
        addr = plan_entry;
        wmask = plan_high ? {{HIGH_W{1'b1}}, {APB_DATA_W{1'b0}}} : {{HIGH_W{1'b0}}, {APB_DATA_W{1'b1}}};
      end else if (i_rd_en && i_rd_bank == 1'(b)) begin
        en = 1'b1;
      end
    end

    sd_ram_sp #(
        .WORDS(PLAN_DEPTH),
        .WIDTH(STORED_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (en),
        .i_we   (we),
        .i_addr (addr),
        .i_wdata({i_win.wdata[HIGH_W-1:0], i_win.wdata}),
        .i_wmask(wmask),
        .o_rdata(o_rd_data[b])
    );
  end

  // response data
  logic read_plan_r;
  logic [2:0] read_word_r;
  logic read_enable_r;

  always_ff @(posedge i_clk) begin
    if (ram_read) begin
      plan_high_r   <= plan_high;
      read_bank_r   <= i_shadow;
      read_plan_r   <= plan_en;
      read_word_r   <= cfg_word;
      read_enable_r <= enable_r[i_shadow][plan_slot(cfg_carrier)];
    end
    if (read_pipe_r[READ_DELAY-1]) begin
      if (read_plan_r) begin
        rdata_r <= plan_high_r ? APB_DATA_W'(o_rd_data[read_bank_r][STORED_W-1:APB_DATA_W]) :
            o_rd_data[read_bank_r][APB_DATA_W-1:0];
      end else begin
        case (read_word_r)
          3'd0: rdata_r <= {27'd0, o_cfg_data[CFG_MODE_LSB+:4], read_enable_r};
          3'd1: rdata_r <= o_cfg_data[CFG_NCO_LSB+:NCO_W];
          3'd2: rdata_r <= o_cfg_data[CFG_PERIOD_LSB+:PERIOD_W];
          3'd3: rdata_r <= APB_DATA_W'(o_cfg_data[CFG_INC_LSB+:SYM_INC_W]);
          3'd4: rdata_r <= APB_DATA_W'(o_cfg_data[CFG_GAINS_LSB+:16]);
          default: rdata_r <= APB_DATA_W'(o_cfg_data[CFG_TAN_LSB+:WIN_TAN_W]);
        endcase
      end
    end else if (accept) begin
      rdata_r <= (refuse || i_win.write || ram_read) ? '0 : reg_rdata;
    end
  end

  assign o_win.ack   = ack_r;
  assign o_win.err   = err_r;
  assign o_win.rdata = rdata_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // nothing is written to the shadow bank while a switch is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lock |-> !write_cfg && !write_seg && !plan_we);

  // the engine never asks for settings while the window or its own second
  // word holds the settings port
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_rd |-> !cfg_en && !second_r);

  // every accepted request is answered within three clocks, and a request
  // waits at most one clock for the engine
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##[1:3] ack_r);

  // the engine never reads while the window holds the port of its bank
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      plan_en |-> !(i_rd_en && i_rd_bank == i_shadow));

  // an error is always an answer
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r |-> ack_r);
`endif

endmodule
