// Two-port RAM wrapper (one write port, one read port) with a registered read port.
module sd_ram_tp #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_wen,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    input  logic              i_ren,
    input  logic [ADDR_W-1:0] i_raddr,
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
        .i_wen  (i_wen),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_wmask(i_wmask),
        .i_ren  (i_ren),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata)
    );
  end

`ifdef SYNTHESIS
  if (USE_MACROS) begin : g_macros

    // MACRO SELECTION
    // The 32-bit wide 2P family is tiled in width and depth. Port A writes and
    // port B reads.
    localparam int unsigned MACRO_W = 32;
    localparam int unsigned MACRO_WORDS = WORDS <= 64 ? 64 : WORDS <= 256 ? 256 : WORDS <= 512 ? 512 : 1024;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned PAD_W = COLUMNS * MACRO_W;

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [PAD_W-1:0] wdata_pad;
    logic [PAD_W-1:0] wmask_pad;
    logic [ROWS-1:0] row_wen;
    logic [ROWS-1:0] row_ren;
    logic [ROWS-1:0][PAD_W-1:0] row_dout;

    sd_ram_rows #(
        .WORDS      (WORDS),
        .WIDTH      (WIDTH),
        .MACRO_WORDS(MACRO_WORDS),
        .ROWS       (ROWS),
        .PAD_W      (PAD_W)
    ) u_rows (
        .i_clk        (i_clk),
        .i_wen        (i_wen),
        .i_waddr      (i_waddr),
        .i_wdata      (i_wdata),
        .i_wmask      (i_wmask),
        .i_ren        (i_ren),
        .i_raddr      (i_raddr),
        .o_row_wen    (row_wen),
        .o_row_ren    (row_ren),
        .o_macro_waddr(macro_waddr),
        .o_macro_raddr(macro_raddr),
        .o_wdata      (wdata_pad),
        .o_wmask      (wmask_pad),
        .i_row_rdata  (row_dout),
        .o_rdata      (o_rdata)
    );

    // MACRO ARRAY
    // The 64-word macro has no bit mask, so writes to it take the whole word.
    // The deeper ones differ only in the cell name.
    `define SD_RAM_2P_MACRO(CELL) \
    CELL u_macro ( \
        .A_CLK      (i_clk), \
        .A_MEN      (row_wen[r]), \
        .A_WEN      (1'b1), \
        .A_REN      (1'b0), \
        .A_ADDR     (macro_waddr), \
        .A_DIN      (wdata_pad[LSB+:MACRO_W]), \
        .A_DLY      (1'b1), \
        .A_DOUT     (), \
        .A_BM       (wmask_pad[LSB+:MACRO_W]), \
        .A_BIST_CLK (1'b0), \
        .A_BIST_EN  (1'b0), \
        .A_BIST_MEN (1'b0), \
        .A_BIST_WEN (1'b0), \
        .A_BIST_REN (1'b0), \
        .A_BIST_ADDR('0), \
        .A_BIST_DIN ('0), \
        .A_BIST_BM  ('0), \
        .B_CLK      (i_clk), \
        .B_MEN      (row_ren[r]), \
        .B_WEN      (1'b0), \
        .B_REN      (1'b1), \
        .B_ADDR     (macro_raddr), \
        .B_DIN      ('0), \
        .B_DLY      (1'b1), \
        .B_DOUT     (row_dout[r][LSB+:MACRO_W]), \
        .B_BM       ('0), \
        .B_BIST_CLK (1'b0), \
        .B_BIST_EN  (1'b0), \
        .B_BIST_MEN (1'b0), \
        .B_BIST_WEN (1'b0), \
        .B_BIST_REN (1'b0), \
        .B_BIST_ADDR('0), \
        .B_BIST_DIN ('0), \
        .B_BIST_BM  ('0) \
    );

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        localparam int unsigned LSB = c * MACRO_W;

        if (MACRO_WORDS == 64) begin : g_64
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (i_clk),
              .A_MEN (row_wen[r]),
              .A_WEN (1'b1),
              .A_REN (1'b0),
              .A_ADDR(macro_waddr),
              .A_DIN (wdata_pad[LSB+:MACRO_W]),
              .A_DLY (1'b1),
              .A_DOUT(),
              .B_CLK (i_clk),
              .B_MEN (row_ren[r]),
              .B_WEN (1'b0),
              .B_REN (1'b1),
              .B_ADDR(macro_raddr),
              .B_DIN ('0),
              .B_DLY (1'b1),
              .B_DOUT(row_dout[r][LSB+:MACRO_W])
          );
        end else if (MACRO_WORDS == 256) begin : g_256
          `SD_RAM_2P_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
        end else if (MACRO_WORDS == 512) begin : g_512
          `SD_RAM_2P_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
        end else begin : g_1024
          `SD_RAM_2P_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
        end
      end
    end
    `undef SD_RAM_2P_MACRO

  end
`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  if (WORDS >= 64) begin : g_macro_checks
    // The macros have no collision logic, so a read of the word being
    // written would return an undefined value on silicon.
    assert property (@(posedge i_clk) i_wen && i_ren |-> i_waddr != i_raddr)
    else $error("sd_ram_tp: read and write of address %0d in the same clock", i_raddr);

    if (WORDS <= 64) begin : g_full_mask
      assert property (@(posedge i_clk) i_wen |-> &i_wmask)
      else $error("sd_ram_tp: partial write mask on a 64-word macro");
    end
  end
`endif

endmodule

`ifdef SYNTHESIS
// MACRO PORT DECLARATIONS
// The PDK's Liberty views give the timing. These empty declarations only let
// an elaboration without the Liberty files (make elab) see the ports.
(* blackbox *)
module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);
endmodule

(* blackbox *)
module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);
endmodule

(* blackbox *)
module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 9:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 9:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 9:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 9:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);
endmodule
`endif
