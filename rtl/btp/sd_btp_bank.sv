// Plan banks, segment tables and carrier settings, with the register window.
module sd_btp_bank
  import sd_pkg::*;
  import sd_btp_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_shadow,
    input  logic                                          i_lock,
    input  win_req_t                                      i_win,
    output win_rsp_t                                      o_win,
    // engine read port
    input  logic                                          i_rd_en,
    input  logic                                          i_rd_bank,
    input  logic          [ENTRY_W-1:0]                   i_rd_entry,
    output stored_entry_t [        1:0]                   o_rd_data,
    output logic                                          o_port_busy,
    output segment_t      [        1:0][NUM_CARRIERS-1:0] o_seg,
    output carrier_cfg_t  [        1:0][NUM_CARRIERS-1:0] o_cfg
);

  localparam int unsigned HIGH_W = STORED_W - APB_DATA_W;
  localparam int unsigned READ_DELAY = 2;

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

  assign accept = i_win.req && !reading_r && !ack_r;
  assign refuse = (area == AREA_NONE) || (i_win.write && i_lock);
  assign write_cfg = accept && !refuse && i_win.write && area == AREA_CFG;
  assign write_seg = accept && !refuse && i_win.write && area == AREA_SEG;
  assign plan_en = accept && !refuse && area == AREA_PLAN;
  assign plan_we = plan_en && i_win.write;
  assign o_port_busy = plan_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r <= 1'b0;
      read_pipe_r <= '0;
      ack_r <= 1'b0;
      err_r <= 1'b0;
    end else begin
      read_pipe_r <= {read_pipe_r[READ_DELAY-2:0], plan_en && !plan_we};
      if (plan_en && !plan_we) begin
        reading_r <= 1'b1;
      end else if (read_pipe_r[READ_DELAY-1]) begin
        reading_r <= 1'b0;
      end
      ack_r <= (accept && !(plan_en && !plan_we)) || read_pipe_r[READ_DELAY-1];
      err_r <= accept && refuse;
    end
  end

  // ---------------------------------------------------------------------------
  // SETTINGS AND SEGMENT FLOPS
  // ---------------------------------------------------------------------------
  segment_t [1:0][NUM_CARRIERS-1:0] seg_r;
  carrier_cfg_t [1:0][NUM_CARRIERS-1:0] cfg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seg_r <= '0;
      cfg_r <= '0;
    end else begin
      if (write_seg) begin
        seg_r[i_shadow][seg_carrier] <= i_win.wdata[$bits(segment_t)-1:0];
      end
      if (write_cfg) begin
        case (cfg_word)
          3'd0: begin
            cfg_r[i_shadow][cfg_carrier].enable <= i_win.wdata[0];
            cfg_r[i_shadow][cfg_carrier].rolloff <= rolloff_t'(i_win.wdata[2:1]);
            cfg_r[i_shadow][cfg_carrier].win_track <= i_win.wdata[3];
            cfg_r[i_shadow][cfg_carrier].llr6 <= i_win.wdata[4];
          end
          3'd1: cfg_r[i_shadow][cfg_carrier].nco_freq <= i_win.wdata;
          3'd2: cfg_r[i_shadow][cfg_carrier].sym_period <= i_win.wdata;
          3'd3: cfg_r[i_shadow][cfg_carrier].sym_inc <= i_win.wdata[SYM_INC_W-1:0];
          3'd4: begin
            cfg_r[i_shadow][cfg_carrier].tim_kp_shift <= i_win.wdata[3:0];
            cfg_r[i_shadow][cfg_carrier].tim_ki_shift <= i_win.wdata[7:4];
            cfg_r[i_shadow][cfg_carrier].car_kp_shift <= i_win.wdata[11:8];
            cfg_r[i_shadow][cfg_carrier].car_ki_shift <= i_win.wdata[15:12];
          end
          3'd5: cfg_r[i_shadow][cfg_carrier].win_tan <= i_win.wdata[WIN_TAN_W-1:0];
          default: ;
        endcase
      end
    end
  end

  assign o_seg = seg_r;
  assign o_cfg = cfg_r;

  // register read mux
  always_comb begin
    carrier_cfg_t cfg;
    cfg = cfg_r[i_shadow][cfg_carrier];
    reg_rdata = '0;
    if (area == AREA_SEG) begin
      reg_rdata = APB_DATA_W'(seg_r[i_shadow][seg_carrier]);
    end else begin
      case (cfg_word)
        3'd0: reg_rdata = {27'd0, cfg.llr6, cfg.win_track, cfg.rolloff, cfg.enable};
        3'd1: reg_rdata = cfg.nco_freq;
        3'd2: reg_rdata = cfg.sym_period;
        3'd3: reg_rdata = APB_DATA_W'(cfg.sym_inc);
        3'd4:
        reg_rdata = {16'd0, cfg.car_ki_shift, cfg.car_kp_shift, cfg.tim_ki_shift, cfg.tim_kp_shift};
        3'd5: reg_rdata = APB_DATA_W'(cfg.win_tan);
        default: reg_rdata = '0;
      endcase
    end
  end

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
  always_ff @(posedge i_clk) begin
    if (plan_en && !plan_we) begin
      plan_high_r <= plan_high;
      read_bank_r <= i_shadow;
    end
    if (read_pipe_r[READ_DELAY-1]) begin
      rdata_r <= plan_high_r ? APB_DATA_W'(o_rd_data[read_bank_r][STORED_W-1:APB_DATA_W]) :
          o_rd_data[read_bank_r][APB_DATA_W-1:0];
    end else if (accept) begin
      rdata_r <= (refuse || i_win.write || area == AREA_PLAN) ? '0 : reg_rdata;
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

  // every accepted request is answered within three clocks
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> ##[1:3] ack_r);

  // the engine never reads while the window holds the port of its bank
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      plan_en |-> !(i_rd_en && i_rd_bank == i_shadow));

  // an error is always an answer
  assert property (@(posedge i_clk) disable iff (!i_rst_n) err_r |-> ack_r);
`endif

endmodule
