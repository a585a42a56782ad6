// Polyphase channelizer: 16 channels of 8 Msps, two per clock.
module sd_chan
  import sd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_valid,
    input  cplx_t                            i_data,
    output chan_item_t [NUM_LANES-1:0]       o_lane
);
endmodule
