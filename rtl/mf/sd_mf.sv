// Matched filter, Farrow interpolator and Gardner timing loop for one lane.
module sd_mf
  import sd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  tune_item_t               i_item,
    input  burst_desc_t              i_desc,
    input  logic [LANE_CHANNELS-1:0] i_active,
    input  tcorr_t                   i_tcorr,
    output mf_item_t                 o_item,
    output burst_desc_t              o_desc,
    output logic                     o_late_corr
);
endmodule
