// Max-log LLR demapper.
module sd_map
  import sd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  sym_item_t                i_sym,
    input  burst_hdr_t               i_hdr,
    output llr_item_t                o_llr,
    output burst_hdr_t               o_hdr,
    output burst_end_t               o_end
);
endmodule
