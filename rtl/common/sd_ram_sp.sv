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

    // Behavioural model of the macro array. Read data leaves the macro one
    // clock after the request and is registered once more here, because the
    // macro's clock-to-out leaves no room for logic in the same cycle.
    logic [WIDTH-1:0] mem[WORDS];
    logic [WIDTH-1:0] macro_dout_r;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          mem[i_addr] <= (mem[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
        end else begin
          macro_dout_r <= mem[i_addr];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      o_rdata <= macro_dout_r;
    end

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
    logic [ROWS-1:0] row_en;
    logic [ROWS-1:0][PAD_W-1:0] row_dout;
    logic [PAD_W-1:0] dout;

    always_comb begin
      wdata_pad = '0;
      wmask_pad = '0;
      wdata_pad[WIDTH-1:0] = i_wdata;
      wmask_pad[WIDTH-1:0] = i_wmask;
    end

    // ROW SELECT
    // Each macro holds its output until its next read, like the model, so
    // only the row of the last read has to be kept.
    if (ROWS > 1) begin : g_rows
      localparam int unsigned ROW_W = ADDR_W - MACRO_ADDR_W;

      logic [ROW_W-1:0] row_sel;
      logic [ROW_W-1:0] row_r;

      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row_sel = i_addr[ADDR_W-1:MACRO_ADDR_W];

      for (genvar r = 0; r < ROWS; r++) begin : g_enable
        assign row_en[r] = i_en && (row_sel == ROW_W'(r));
      end

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row_sel;
        end
      end

      assign dout = row_dout[row_r];
    end else begin : g_one_row
      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_W-1:0] = i_addr;
      end

      assign row_en = i_en;
      assign dout   = row_dout[0];
    end

    always_ff @(posedge i_clk) begin
      o_rdata <= dout[WIDTH-1:0];
    end

    // MACRO ARRAY
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        localparam int unsigned LSB = c * MACRO_W;

        if (MACRO_WORDS == 64) begin : g_64
          RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_en[r]),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (wdata_pad[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_dout[r][LSB+:MACRO_W]),
              .A_BM       (wmask_pad[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 256) begin : g_256
          RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_en[r]),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (wdata_pad[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_dout[r][LSB+:MACRO_W]),
              .A_BM       (wmask_pad[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else if (MACRO_WORDS == 512) begin : g_512
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_en[r]),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (wdata_pad[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_dout[r][LSB+:MACRO_W]),
              .A_BM       (wmask_pad[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end else begin : g_1024
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
              .A_CLK      (i_clk),
              .A_MEN      (row_en[r]),
              .A_WEN      (i_we),
              .A_REN      (!i_we),
              .A_ADDR     (macro_addr),
              .A_DIN      (wdata_pad[LSB+:MACRO_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (row_dout[r][LSB+:MACRO_W]),
              .A_BM       (wmask_pad[LSB+:MACRO_W]),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR('0),
              .A_BIST_DIN ('0),
              .A_BIST_BM  ('0)
          );
        end
      end
    end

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
