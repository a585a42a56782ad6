// Miter of sd_regs and its M23 mutant: same inputs, every output compared.
module miter
  import sd_pkg::*;
  import sd_regs_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_in,
    input logic                                        psel,
    input logic                                        penable,
    input logic                                        pwrite,
    input logic     [  APB_ADDR_W-1:0]                 paddr,
    input logic     [  APB_DATA_W-1:0]                 pwdata,
    input logic     [             3:0]                 pstrb,
    input win_rsp_t                                    win,
    input logic                                        dma_idle,
    input logic                                        plan_busy,
    input logic                                        bank,
    input logic                                        switch_pending,
    input logic     [        SF_W-1:0]                 sf_count,
    input time_t                                       now,
    input logic     [            31:0]                 fe_power,
    input cplx_t                                       fe_dc,
    input logic     [NUM_CARRIERS-1:0]                 active,
    input logic     [NUM_CARRIERS-1:0][RING_OFS_W-1:0] llr_wr,
    input logic     [            15:0]                 rec_wr,
    input logic                                        rec_written,
    input logic                                        rec_ring_full,
    input logic                                        detected,
    input logic                                        dropped,
    input logic                                        bus_error,
    input logic                                        plan_switched,
    input logic                                        plan_error,
    input logic                                        power_ready,
    input logic     [   NUM_LANES-1:0]                 late_corr
);

  // RESET IN THE FIRST CLOCK
  // Both copies start from the same state and see reset first. Reset is free
  // after that, so a reset at any later clock is covered too.
  logic first = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) first <= 1'b0;

  assign rst_n = first ? 1'b0 : rst_in;

  // COPIES
  typedef struct packed {
    logic [APB_DATA_W-1:0] prdata;
    logic pready;
    logic pslverr;
    logic run;
    logic sf_ext;
    logic [31:0] sf_len;
    logic [31:0] sf_delay;
    logic switch_req;
    fe_cfg_t fe_cfg;
    uw_entry_t [UW_ENTRIES-1:0] uw_table;
    llr_ring_cfg_t [NUM_CARRIERS-1:0] llr_ring;
    rec_ring_cfg_t rec_ring;
    win_req_t win;
    logic irq;
  } outputs_t;

  outputs_t gold;
  outputs_t gate;

  sd_regs u_gold (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_prdata        (gold.prdata),
      .o_pready        (gold.pready),
      .o_pslverr       (gold.pslverr),
      .o_run           (gold.run),
      .o_sf_ext        (gold.sf_ext),
      .o_sf_len        (gold.sf_len),
      .o_sf_delay      (gold.sf_delay),
      .o_switch_req    (gold.switch_req),
      .o_fe_cfg        (gold.fe_cfg),
      .o_uw_table      (gold.uw_table),
      .o_llr_ring      (gold.llr_ring),
      .o_rec_ring      (gold.rec_ring),
      .o_win           (gold.win),
      .i_win           (win),
      .i_dma_idle      (dma_idle),
      .i_plan_busy     (plan_busy),
      .i_bank          (bank),
      .i_switch_pending(switch_pending),
      .i_sf_count      (sf_count),
      .i_time          (now),
      .i_fe_power      (fe_power),
      .i_fe_dc         (fe_dc),
      .i_active        (active),
      .i_llr_wr        (llr_wr),
      .i_rec_wr        (rec_wr),
      .i_rec_written   (rec_written),
      .i_rec_ring_full (rec_ring_full),
      .i_detected      (detected),
      .i_dropped       (dropped),
      .i_bus_error     (bus_error),
      .i_plan_switched (plan_switched),
      .i_plan_error    (plan_error),
      .i_power_ready   (power_ready),
      .i_late_corr     (late_corr),
      .o_irq           (gold.irq)
  );

  sd_regs_mutant u_gate (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_prdata        (gate.prdata),
      .o_pready        (gate.pready),
      .o_pslverr       (gate.pslverr),
      .o_run           (gate.run),
      .o_sf_ext        (gate.sf_ext),
      .o_sf_len        (gate.sf_len),
      .o_sf_delay      (gate.sf_delay),
      .o_switch_req    (gate.switch_req),
      .o_fe_cfg        (gate.fe_cfg),
      .o_uw_table      (gate.uw_table),
      .o_llr_ring      (gate.llr_ring),
      .o_rec_ring      (gate.rec_ring),
      .o_win           (gate.win),
      .i_win           (win),
      .i_dma_idle      (dma_idle),
      .i_plan_busy     (plan_busy),
      .i_bank          (bank),
      .i_switch_pending(switch_pending),
      .i_sf_count      (sf_count),
      .i_time          (now),
      .i_fe_power      (fe_power),
      .i_fe_dc         (fe_dc),
      .i_active        (active),
      .i_llr_wr        (llr_wr),
      .i_rec_wr        (rec_wr),
      .i_rec_written   (rec_written),
      .i_rec_ring_full (rec_ring_full),
      .i_detected      (detected),
      .i_dropped       (dropped),
      .i_bus_error     (bus_error),
      .i_plan_switched (plan_switched),
      .i_plan_error    (plan_error),
      .i_power_ready   (power_ready),
      .i_late_corr     (late_corr),
      .o_irq           (gate.irq)
  );

  // PROPERTY
  always_comb begin
    if (!first) assert (gold == gate);
  end

endmodule
