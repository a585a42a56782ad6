// Address split, row enables and read select of a tiled macro array.
module sd_ram_rows #(
    parameter  int unsigned WORDS        = 1024,
    parameter  int unsigned WIDTH        = 32,
    parameter  int unsigned MACRO_WORDS  = 1024,
    parameter  int unsigned ROWS         = 1,
    parameter  int unsigned PAD_W        = 32,
    localparam int unsigned ADDR_W       = $clog2(WORDS),
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS)
) (
    input  logic                               i_clk,
    input  logic                               i_wen,
    input  logic [      ADDR_W-1:0]            i_waddr,
    input  logic [       WIDTH-1:0]            i_wdata,
    input  logic [       WIDTH-1:0]            i_wmask,
    input  logic                               i_ren,
    input  logic [      ADDR_W-1:0]            i_raddr,
    output logic [        ROWS-1:0]            o_row_wen,
    output logic [        ROWS-1:0]            o_row_ren,
    output logic [MACRO_ADDR_W-1:0]            o_macro_waddr,
    output logic [MACRO_ADDR_W-1:0]            o_macro_raddr,
    output logic [       PAD_W-1:0]            o_wdata,
    output logic [       PAD_W-1:0]            o_wmask,
    input  logic [        ROWS-1:0][PAD_W-1:0] i_row_rdata,
    output logic [       WIDTH-1:0]            o_rdata
);

  logic [PAD_W-1:0] rdata;

  always_comb begin
    o_wdata = '0;
    o_wmask = '0;
    o_wdata[WIDTH-1:0] = i_wdata;
    o_wmask[WIDTH-1:0] = i_wmask;
  end

  // ROW SELECT
  // Each macro holds its output until its next read, so only the row of the
  // last read has to be kept.
  if (ROWS > 1) begin : g_rows
    localparam int unsigned ROW_W = ADDR_W - MACRO_ADDR_W;

    logic [ROW_W-1:0] wrow_sel;
    logic [ROW_W-1:0] rrow_sel;
    logic [ROW_W-1:0] row_r;  // row of the last read

    assign o_macro_waddr = i_waddr[MACRO_ADDR_W-1:0];
    assign o_macro_raddr = i_raddr[MACRO_ADDR_W-1:0];
    assign wrow_sel = i_waddr[ADDR_W-1:MACRO_ADDR_W];
    assign rrow_sel = i_raddr[ADDR_W-1:MACRO_ADDR_W];

    for (genvar r = 0; r < ROWS; r++) begin : g_enable
      assign o_row_wen[r] = i_wen && (wrow_sel == ROW_W'(r));
      assign o_row_ren[r] = i_ren && (rrow_sel == ROW_W'(r));
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        row_r <= rrow_sel;
      end
    end

    assign rdata = i_row_rdata[row_r];
  end else begin : g_one_row
    always_comb begin
      o_macro_waddr = '0;
      o_macro_raddr = '0;
      o_macro_waddr[ADDR_W-1:0] = i_waddr;
      o_macro_raddr[ADDR_W-1:0] = i_raddr;
    end

    assign o_row_wen = i_wen;
    assign o_row_ren = i_ren;
    assign rdata = i_row_rdata[0];
  end

  always_ff @(posedge i_clk) begin
    o_rdata <= rdata[WIDTH-1:0];
  end

endmodule
