// Unique-word detector with segmented non-coherent correlators.
module sd_det
  import sd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  mf_item_t                     i_item,
    input  burst_desc_t                  i_desc,
    input  uw_entry_t [UW_ENTRIES-1:0]   i_uw_table,
    input  logic [LANE_CHANNELS-1:0]     i_active,
    output detection_t                   o_det,
    output outcome_t                     o_miss,
    output det_note_t                    o_note
);
endmodule
