// Plan RAM stand-in for the switch proof: every read returns a free value.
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

  (* anyseq *) wire [WIDTH-1:0] free_data;  // a wire, so the reader leaves it undriven

  assign o_rdata = free_data;

endmodule
