// Register map of the burst demodulator.
package sd_regs_pkg;
  import sd_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h5344_0100;

  // Global registers, byte addresses
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 16'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 16'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 16'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_SF_LEN = 16'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SF_DELAY = 16'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_SF_COUNT = 16'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_PLAN_SWITCH = 16'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIME_LO = 16'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_TIME_HI = 16'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_FE_CTRL = 16'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_FE_POWER = 16'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_FE_DC = 16'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 16'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 16'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_CARRIER_ACTIVE = 16'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_BASE = 16'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_SIZE = 16'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_RD = 16'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_REC_WR = 16'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FIRST = 16'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_LAST = 16'h064;

  localparam int unsigned NUM_COUNTERS = 6;
  localparam int unsigned CNT_W = 32;

  typedef enum logic [2:0] {
    CNT_DETECTED   = 3'd0,
    CNT_MISSED     = 3'd1,
    CNT_DROPPED    = 3'd2,
    CNT_PLAN_ERROR = 3'd3,
    CNT_LATE_CORR  = 3'd4,
    CNT_BUS_ERROR  = 3'd5
  } counter_t;

  // IRQ_STATUS bit positions
  typedef enum logic [3:0] {
    IRQ_REC_WRITTEN     = 4'd0,
    IRQ_REC_RING_FULL   = 4'd1,
    IRQ_PLAN_SWITCHED   = 4'd2,
    IRQ_PLAN_ERROR      = 4'd3,
    IRQ_DROPPED         = 4'd4,
    IRQ_BUS_ERROR       = 4'd5,
    IRQ_POWER_READY     = 4'd6,
    IRQ_LATE_CORRECTION = 4'd7,
    IRQ_MISSED          = 4'd8,
    IRQ_DETECTED        = 4'd9
  } irq_bit_t;

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_LLR,
    AREA_UW,
    AREA_WINDOW
  } area_t;

  localparam int unsigned REC_ALIGN_W = 5;  // record ring base, 32 bytes
  localparam int unsigned LLR_ALIGN_W = 3;  // LLR ring base, size and pointer, 8 bytes

  function automatic area_t decode_area(input logic [APB_ADDR_W-1:0] addr);
    if (addr[15:8] == 8'h00) begin
      return (addr <= ADDR_CNT_LAST && addr != 16'h03C) ? AREA_GLOBAL : AREA_NONE;
    end else if (addr[15:8] == 8'h01) begin
      return AREA_LLR;
    end else if (addr[15:8] == 8'h04) begin
      return AREA_UW;
    end else if (addr[15:9] == 7'h04 || addr[15:6] == 10'h030 || addr[15:13] == 3'b001) begin
      return AREA_WINDOW;
    end
    return AREA_NONE;
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge_bytes(
      input logic [APB_DATA_W-1:0] old, input logic [APB_DATA_W-1:0] wdata, input logic [3:0] strb);
    logic [APB_DATA_W-1:0] value;
    value = old;
    for (int b = 0; b < 4; b++) begin
      value[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return value;
  endfunction

endpackage
