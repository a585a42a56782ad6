// Burst estimator, sample ring and payload readout for one lane.
module sd_est
  import sd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  mf_item_t                     i_item,
    input  detection_t                   i_det,
    input  uw_entry_t [UW_ENTRIES-1:0]   i_uw_table,
    input  logic [LANE_CHANNELS-1:0]     i_active,
    output tcorr_t                       o_tcorr,
    output sym_item_t                    o_sym,
    output burst_hdr_t                   o_hdr
);
endmodule
