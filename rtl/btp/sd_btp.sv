// Burst time plan: superframes, plan banks, apertures, tickets and enables.
module sd_btp
  import sd_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_run,
    input  logic                              i_sf_ext,
    input  logic [31:0]                       i_sf_len,
    input  logic [31:0]                       i_sf_delay,
    input  logic                              i_sf_strobe,
    input  logic                              i_switch_req,
    input  win_req_t                          i_win,
    output win_rsp_t                          o_win,
    input  uw_entry_t [UW_ENTRIES-1:0]        i_uw_table,
    input  det_note_t [NUM_LANES-1:0]         i_note,
    input  burst_end_t [NUM_LANES-1:0]        i_end,
    input  logic [NUM_CARRIERS-1:0]           i_seq_busy,
    output open_req_t [NUM_LANES-1:0]         o_open,
    output logic [NUM_CARRIERS-1:0]           o_feed,
    output logic [NUM_CARRIERS-1:0]           o_active,
    output ticket_t                           o_ticket,
    output time_t                             o_time,
    output logic [SF_W-1:0]                   o_sf_count,
    output logic                              o_bank,
    output logic                              o_switch_pending,
    output logic                              o_busy,
    output logic                              o_plan_error,
    output logic                              o_plan_switched
);
endmodule
