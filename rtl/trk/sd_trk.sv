// Derotator and decision-directed carrier loop with a phase window.
module sd_trk
  import sd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  sym_item_t                i_sym,
    input  burst_hdr_t               i_hdr,
    input  logic [LANE_CHANNELS-1:0] i_active,
    output sym_item_t                o_sym,
    output burst_hdr_t               o_hdr
);
endmodule
