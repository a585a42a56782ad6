// AXI4 write master for LLR rings and the record ring, with the record sequencer.
module sd_dma
  import sd_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  llr_item_t [NUM_LANES-1:0]              i_llr,
    input  burst_hdr_t [NUM_LANES-1:0]             i_hdr,
    input  ticket_t                                i_ticket,
    input  outcome_t [NUM_LANES-1:0]               i_miss,
    input  llr_ring_cfg_t [NUM_CARRIERS-1:0]       i_llr_ring,
    input  rec_ring_cfg_t                          i_rec_ring,
    output logic [NUM_CARRIERS-1:0][RING_OFS_W-1:0] o_llr_wr,
    output logic [15:0]                            o_rec_wr,
    output logic [NUM_CARRIERS-1:0]                o_seq_busy,
    output logic                                   o_idle,
    output logic                                   o_rec_written,
    output logic                                   o_rec_ring_full,
    output logic                                   o_detected,
    output logic                                   o_dropped,
    output logic                                   o_bus_error,
    // AXI4 write master
    output logic [AXI_ID_W-1:0]                    o_awid,
    output logic [AXI_ADDR_W-1:0]                  o_awaddr,
    output logic [7:0]                             o_awlen,
    output logic [2:0]                             o_awsize,
    output logic [1:0]                             o_awburst,
    output logic [3:0]                             o_awcache,
    output logic [2:0]                             o_awprot,
    output logic                                   o_awvalid,
    input  logic                                   i_awready,
    output logic [AXI_DATA_W-1:0]                  o_wdata,
    output logic [AXI_STRB_W-1:0]                  o_wstrb,
    output logic                                   o_wlast,
    output logic                                   o_wvalid,
    input  logic                                   i_wready,
    input  logic [AXI_ID_W-1:0]                    i_bid,
    input  logic [1:0]                             i_bresp,
    input  logic                                   i_bvalid,
    output logic                                   o_bready
);
endmodule
