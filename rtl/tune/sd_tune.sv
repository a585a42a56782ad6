// Carrier tuner: NCO mixer and halfband decimation for one lane.
module sd_tune
  import sd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  chan_item_t               i_chan,
    input  open_req_t                i_open,
    input  logic [LANE_CHANNELS-1:0] i_feed,
    input  logic [LANE_CHANNELS-1:0] i_active,
    output tune_item_t               o_item,
    output burst_desc_t              o_desc
);
endmodule
