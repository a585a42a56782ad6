// Single-port RAM wrapper with a registered read port.
module sd_ram_sp #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  // Below 64 words no macro is shallow enough, so the array stays in flops.
`ifdef SYNTHESIS
  localparam bit USE_MACROS = WORDS >= 64;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_model
    sd_ram_model #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_model (
        .i_clk  (i_clk),
        .i_wen  (i_en && i_we),
        .i_waddr(i_addr),
        .i_wdata(i_wdata),
        .i_wmask(i_wmask),
        .i_ren  (i_en && !i_we),
        .i_raddr(i_addr),
        .o_rdata(o_rdata)
    );
  end

`ifdef SYNTHESIS
  if (USE_MACROS) begin : g_macros

    // MACRO SELECTION
    // The 64-bit wide 1P family is tiled in width and depth.
    localparam int unsigned MACRO_W = 64;
    localparam int unsigned MACRO_WORDS = WORDS <= 64 ? 64 : WORDS <= 256 ? 256 : WORDS <= 512 ? 512 : 1024;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned PAD_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] wmask_pad;
    logic [ROWS-1:0] row_wen;
    logic [ROWS-1:0] row_ren;
    logic [ROWS-1:0] row_en;
    logic [ROWS-1:0][PAD_W-1:0] row_dout;

    // One address serves the write and the read side of the row logic.
    sd_ram_rows #(
        .WORDS      (WORDS),
        .WIDTH      (WIDTH),
        .MACRO_WORDS(MACRO_WORDS),
        .ROWS       (ROWS),
        .PAD_W      (PAD_W)
    ) u_rows (
        .i_clk        (i_clk),
        .i_wen        (i_en && i_we),
        .i_waddr      (i_addr),
        .i_wdata      (i_wdata),
        .i_wmask      (i_wmask),
        .i_ren        (i_en && !i_we),
        .i_raddr      (i_addr),
        .o_row_wen    (row_wen),
        .o_row_ren    (row_ren),
        .o_macro_waddr(macro_addr),
        .o_macro_raddr(),
        .o_wdata      (wdata_pad),
        .o_wmask      (wmask_pad),
        .i_row_rdata  (row_dout),
        .o_rdata      (o_rdata)
    );

    assign row_en = row_wen | row_ren;

    // MACRO ARRAY
    // The depths differ only in the cell name.
    `define SD_RAM_1P_MACRO(CELL) \
    CELL u_macro ( \
        .A_CLK      (i_clk), \
        .A_MEN      (row_en[r]), \
        .A_WEN      (i_we), \
        .A_REN      (!i_we), \
        .A_ADDR     (macro_addr), \
        .A_DIN      (wdata_pad[LSB+:MACRO_W]), \
        .A_DLY      (1'b1), \
        .A_DOUT     (row_dout[r][LSB+:MACRO_W]), \
        .A_BM       (wmask_pad[LSB+:MACRO_W]), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN ('0), \
        .A_BIST_BM  ('0) \
    );

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        localparam int unsigned LSB = c * MACRO_W;

        if (MACRO_WORDS == 64) begin : g_64
          `SD_RAM_1P_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
        end else if (MACRO_WORDS == 256) begin : g_256
          `SD_RAM_1P_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
        end else if (MACRO_WORDS == 512) begin : g_512
          `SD_RAM_1P_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
        end else begin : g_1024
          `SD_RAM_1P_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
        end
      end
    end
    `undef SD_RAM_1P_MACRO

  end
`endif

endmodule

`ifdef SYNTHESIS
// MACRO PORT DECLARATIONS
// The PDK's Liberty views give the timing. These empty declarations only let
// an elaboration without the Liberty files (make elab) see the ports.
(* blackbox *)
module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 5:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_1P_256x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_1P_1024x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);
endmodule
`endif
