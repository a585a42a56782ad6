// Flop model of a RAM macro with one write port and one read port.
module sd_ram_model #(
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

  // Read data leaves the macro one clock after the request and is registered
  // once more, because the macro's clock-to-out leaves no room for logic in
  // the same cycle. A read of the word written in the same clock returns the
  // old word.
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

endmodule
