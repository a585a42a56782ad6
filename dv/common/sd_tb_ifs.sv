interface sd_tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface sd_tb_axi_if (
    input logic clk
);
  logic        rst_n;  // memory side, reset with the block or not
  logic [ 3:0] awid;
  logic [31:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
endinterface

interface sd_tb_top_if (
    input logic clk
);
  logic          rst_n;
  logic   [11:0] adc_i;
  logic   [11:0] adc_q;
  logic          sf_strobe;
  logic          irq;
  logic   [15:0] carrier_active;
  longint        now;  // time base as the block counts it
endinterface
