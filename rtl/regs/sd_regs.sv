// APB4 register file, RAM window bridge and interrupt block.
module sd_regs
  import sd_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // APB4 slave
    input  logic                                    i_psel,
    input  logic                                    i_penable,
    input  logic                                    i_pwrite,
    input  logic [APB_ADDR_W-1:0]                   i_paddr,
    input  logic [APB_DATA_W-1:0]                   i_pwdata,
    input  logic [3:0]                              i_pstrb,
    output logic [APB_DATA_W-1:0]                   o_prdata,
    output logic                                    o_pready,
    output logic                                    o_pslverr,
    // control
    output logic                                    o_run,
    output logic                                    o_sf_ext,
    output logic [31:0]                             o_sf_len,
    output logic [31:0]                             o_sf_delay,
    output logic                                    o_switch_req,
    output fe_cfg_t                                 o_fe_cfg,
    output uw_entry_t [UW_ENTRIES-1:0]              o_uw_table,
    output llr_ring_cfg_t [NUM_CARRIERS-1:0]        o_llr_ring,
    output rec_ring_cfg_t                           o_rec_ring,
    output win_req_t                                o_win,
    input  win_rsp_t                                i_win,
    // status
    input  logic                                    i_idle,
    input  logic                                    i_bank,
    input  logic                                    i_switch_pending,
    input  logic [SF_W-1:0]                         i_sf_count,
    input  time_t                                   i_time,
    input  logic [31:0]                             i_fe_power,
    input  cplx_t                                   i_fe_dc,
    input  logic [NUM_CARRIERS-1:0]                 i_active,
    input  logic [NUM_CARRIERS-1:0][RING_OFS_W-1:0] i_llr_wr,
    input  logic [15:0]                             i_rec_wr,
    input  irq_events_t                             i_events,
    output logic                                    o_irq
);
endmodule
