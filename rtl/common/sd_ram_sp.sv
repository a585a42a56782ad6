// Single-port RAM wrapper with a registered read port.
module sd_ram_sp #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [WIDTH-1:0]  i_wdata,
    input  logic [WIDTH-1:0]  i_wmask,
    output logic [WIDTH-1:0]  o_rdata
);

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

endmodule
