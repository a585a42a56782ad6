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

    // A read of the address written in the same clock returns the old word.
    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] macro_dout_r;

    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem[i_waddr] <= (mem[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        macro_dout_r <= mem[i_raddr];
      end
    end

    always_ff @(posedge i_clk) begin
      o_rdata <= macro_dout_r;
    end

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
    logic [PAD_W-1:0] dout;

    always_comb begin
      wdata_pad = '0;
      wmask_pad = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
      wmask_pad[WIDTH-1:0] = i_wmask;
    end

    // ROW SELECT
    if (ROWS > 1) begin : g_rows
      localparam int unsigned ROW_W = ADDR_W - MACRO_ADDR_W;

      logic [ROW_W-1:0] wrow_sel;
      logic [ROW_W-1:0] rrow_sel;
      logic [ROW_W-1:0] row_r;  // row of the last read

      assign macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
      assign macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
      assign wrow_sel = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign rrow_sel = i_raddr[ADDR_W-1:MACRO_ADDR_W];

      for (genvar r = 0; r < ROWS; r++) begin : g_enable
        assign row_wen[r] = i_wen && (wrow_sel == ROW_W'(r));
        assign row_ren[r] = i_ren && (rrow_sel == ROW_W'(r));
      end

      always_ff @(posedge i_clk) begin
        if (i_ren) begin
          row_r <= rrow_sel;
        end
      end

      assign dout = row_dout[row_r];
    end else begin : g_one_row
      always_comb begin
        macro_waddr = '0;
        macro_raddr = '0;
        macro_waddr[ADDR_W-1:0] = i_waddr;
        macro_raddr[ADDR_W-1:0] = i_raddr;
      end

      assign row_wen = i_wen;
      assign row_ren = i_ren;
      assign dout = row_dout[0];
    end

    always_ff @(posedge i_clk) begin
      o_rdata <= dout[WIDTH-1:0];
    end

    // MACRO ARRAY
    // The 64-word macro has no bit mask, so writes to it take the whole word.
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
          RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_wen[r]),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (macro_waddr),
              .A_DIN      (wdata_pad[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wmask_pad[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (row_ren[r]),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (macro_raddr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (row_dout[r][LSB+:MACRO_W]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 512) begin : g_512
          RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_wen[r]),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (macro_waddr),
              .A_DIN      (wdata_pad[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wmask_pad[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (row_ren[r]),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (macro_raddr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (row_dout[r][LSB+:MACRO_W]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end else begin : g_1024
          RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_wen[r]),
              .A_WEN      (1'b1),
              .A_REN      (1'b0),
              .A_ADDR     (macro_waddr),
              .A_DIN      (wdata_pad[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (),
              .A_BM       (wmask_pad[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0),
              .B_CLK      (i_clk),
              .B_MEN      (row_ren[r]),
              .B_WEN      (1'b0),
              .B_REN      (1'b1),
              .B_ADDR     (macro_raddr),
              .B_DIN      ('0),
              .B_DLY      (1'b1),
              .B_DOUT     (row_dout[r][LSB+:MACRO_W]),
              .B_BM       ('0),
              .B_BIST_CLK (1'b0),
              .B_BIST_EN  (1'b0),
              .B_BIST_MEN (1'b0),
              .B_BIST_WEN (1'b0),
              .B_BIST_REN (1'b0),
              .B_BIST_ADDR('0),
              .B_BIST_DIN ('0),
              .B_BIST_BM  ('0)
          );
        end
      end
    end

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
