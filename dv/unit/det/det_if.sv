interface det_if (
    input logic clk
);
  import sd_pkg::*;

  logic rst_n;
  mf_item_t item;
  logic open;
  burst_desc_t desc;
  uw_entry_t [UW_ENTRIES-1:0] uw_table;
  logic [LANE_CHANNELS-1:0] active;
  detection_t det;
  outcome_t miss;
  det_note_t note;
endinterface
