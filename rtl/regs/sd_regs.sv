// APB4 register file, RAM window bridge and interrupt block.
module sd_regs
  import sd_pkg::*;
  import sd_regs_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // APB4 slave
    input  logic                                             i_psel,
    input  logic                                             i_penable,
    input  logic                                             i_pwrite,
    input  logic          [  APB_ADDR_W-1:0]                 i_paddr,
    input  logic          [  APB_DATA_W-1:0]                 i_pwdata,
    input  logic          [             3:0]                 i_pstrb,
    output logic          [  APB_DATA_W-1:0]                 o_prdata,
    output logic                                             o_pready,
    output logic                                             o_pslverr,
    // control
    output logic                                             o_run,
    output logic                                             o_sf_ext,
    output logic          [            31:0]                 o_sf_len,
    output logic          [            31:0]                 o_sf_delay,
    output logic                                             o_switch_req,
    output fe_cfg_t                                          o_fe_cfg,
    output uw_entry_t     [  UW_ENTRIES-1:0]                 o_uw_table,
    output llr_ring_cfg_t [NUM_CARRIERS-1:0]                 o_llr_ring,
    output rec_ring_cfg_t                                    o_rec_ring,
    output win_req_t                                         o_win,
    input  win_rsp_t                                         i_win,
    // status
    input  logic                                             i_dma_idle,
    input  logic                                             i_plan_busy,
    input  logic                                             i_bank,
    input  logic                                             i_switch_pending,
    input  logic          [        SF_W-1:0]                 i_sf_count,
    input  time_t                                            i_time,
    input  logic          [            31:0]                 i_fe_power,
    input  cplx_t                                            i_fe_dc,
    input  logic          [NUM_CARRIERS-1:0]                 i_active,
    input  logic          [NUM_CARRIERS-1:0][RING_OFS_W-1:0] i_llr_wr,
    input  logic          [            15:0]                 i_rec_wr,
    // events
    input  logic                                             i_rec_written,
    input  logic                                             i_rec_ring_full,
    input  logic                                             i_detected,
    input  logic                                             i_dropped,
    input  logic                                             i_bus_error,
    input  logic                                             i_plan_switched,
    input  logic                                             i_plan_error,
    input  logic                                             i_power_ready,
    input  logic          [   NUM_LANES-1:0]                 i_late_corr,
    output logic                                             o_irq
);

  typedef enum logic [2:0] {
    XFER_IDLE,
    XFER_REG,   // register answer in the next clock
    XFER_WIN,   // window access outstanding
    XFER_RMW,   // partial plan write, reading the old word
    XFER_DONE   // response presented
  } xfer_t;

  // ---------------------------------------------------------------------------
  // DECODE
  // ---------------------------------------------------------------------------
  // Reads decode the address of the setup phase, writes the registered one.
  logic [APB_ADDR_W-1:0] addr;
  area_t area;
  carrier_t llr_carrier;
  logic [1:0] llr_word;
  logic [UW_IDX_W-1:0] uw_entry;
  logic [2:0] uw_word;
  logic plan_area;

  assign addr = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign area = decode_area(addr);
  assign llr_carrier = addr[7:4];
  assign llr_word = addr[3:2];
  assign uw_entry = addr[7:5];
  assign uw_word = addr[4:2];
  assign plan_area = addr[15:13] == 3'b001;

  logic [APB_ADDR_W-1:2] req_addr_r;
  logic [APB_ADDR_W-1:0] wr_addr;
  area_t wr_area;
  carrier_t wr_llr_carrier;
  logic [1:0] wr_llr_word;
  logic [UW_IDX_W-1:0] wr_uw_entry;
  logic [2:0] wr_uw_word;

  assign wr_addr = {req_addr_r, 2'b00};
  assign wr_area = decode_area(wr_addr);
  assign wr_llr_carrier = wr_addr[7:4];
  assign wr_llr_word = wr_addr[3:2];
  assign wr_uw_entry = wr_addr[7:5];
  assign wr_uw_word = wr_addr[4:2];

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  localparam int unsigned LLR_OFS_W = RING_OFS_W - LLR_ALIGN_W;

  logic run_r;
  logic sf_ext_r;
  logic [31:0] sf_len_r;
  logic [31:0] sf_delay_r;
  logic switch_req_r;
  fe_cfg_t fe_cfg_r;
  logic [IRQ_W-1:0] irq_status_r;
  logic [IRQ_W-1:0] irq_enable_r;
  logic [15:0] time_hi_r;
  logic [AXI_ADDR_W-1:REC_ALIGN_W] rec_base_r;
  logic [15:0] rec_size_r;
  logic [15:0] rec_rd_r;
  logic [NUM_CARRIERS-1:0][AXI_ADDR_W-1:LLR_ALIGN_W] llr_base_r;
  logic [NUM_CARRIERS-1:0][LLR_OFS_W-1:0] llr_size_r;
  logic [NUM_CARRIERS-1:0][LLR_OFS_W-1:0] llr_rd_r;
  uw_entry_t [UW_ENTRIES-1:0] uw_r;
  logic [NUM_COUNTERS-1:0][CNT_W-1:0] count_r;
  logic run_seen_r;
  logic running_r;

  rec_ring_cfg_t rec_ring;
  llr_ring_cfg_t [NUM_CARRIERS-1:0] llr_ring;

  always_comb begin
    rec_ring.base = {rec_base_r, REC_ALIGN_W'(0)};
    rec_ring.size = rec_size_r;
    rec_ring.rd   = rec_rd_r;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      llr_ring[c].base = {llr_base_r[c], LLR_ALIGN_W'(0)};
      llr_ring[c].size = {llr_size_r[c], LLR_ALIGN_W'(0)};
      llr_ring[c].rd   = {llr_rd_r[c], LLR_ALIGN_W'(0)};
    end
  end

  // A request is pending for the status, the window lock and later
  // PLAN_SWITCH writes from the clock after its write, one clock before
  // sd_btp shows it.
  logic switch_pending;

  assign switch_pending = i_switch_pending || switch_req_r;

  logic idle;

  assign idle = i_dma_idle && !i_plan_busy;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  // Both lanes can discard a correction in the same clock, while the counter
  // takes one event per clock, so the surplus is counted in later clocks.
  localparam int unsigned LATE_W = 2;

  logic [LATE_W-1:0] late_pending_r;
  logic [  LATE_W:0] late_total;

  assign late_total = (LATE_W + 1)'(late_pending_r) + (LATE_W + 1)'(i_late_corr[0]) +
      (LATE_W + 1)'(i_late_corr[1]);

  // The count loads every clock. It is zero whenever the total is, so no
  // enable is needed to hold it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_pending_r <= '0;
    end else begin
      late_pending_r <= (late_total == '0) ? '0 : LATE_W'(late_total - 1'b1);
    end
  end

  logic late_event;
  logic missed;
  logic [IRQ_W-1:0] irq_event;
  logic [NUM_COUNTERS-1:0] count_event;

  assign late_event = late_total != '0;
  assign missed = i_rec_written && !i_detected && !i_dropped;

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_REC_WRITTEN] = i_rec_written;
    irq_event[IRQ_REC_RING_FULL] = i_rec_ring_full;
    irq_event[IRQ_PLAN_SWITCHED] = i_plan_switched;
    irq_event[IRQ_PLAN_ERROR] = i_plan_error;
    irq_event[IRQ_DROPPED] = i_dropped;
    irq_event[IRQ_BUS_ERROR] = i_bus_error;
    irq_event[IRQ_POWER_READY] = i_power_ready;
    irq_event[IRQ_LATE_CORRECTION] = late_event;
    irq_event[IRQ_MISSED] = missed;
    irq_event[IRQ_DETECTED] = i_detected;

    count_event = '0;
    count_event[CNT_DETECTED] = i_detected;
    count_event[CNT_MISSED] = missed;
    count_event[CNT_DROPPED] = i_dropped;
    count_event[CNT_PLAN_ERROR] = i_plan_error;
    count_event[CNT_LATE_CORR] = late_event;
    count_event[CNT_BUS_ERROR] = i_bus_error;
  end

  // ---------------------------------------------------------------------------
  // READ MUX
  // ---------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] reg_rdata;
  logic [2:0] counter;

  assign counter = 3'((addr - ADDR_CNT_FIRST) >> 2);

  always_comb begin
    reg_rdata = '0;
    case (area)
      AREA_GLOBAL: begin
        if (addr >= ADDR_CNT_FIRST) begin
          reg_rdata = count_r[counter];
        end else begin
          case (addr)
            ADDR_ID: reg_rdata = ID_VALUE;
            ADDR_CTRL: reg_rdata = {30'd0, sf_ext_r, run_r};
            ADDR_STATUS: reg_rdata = {28'd0, running_r, switch_pending, i_bank, idle};
            ADDR_SF_LEN: reg_rdata = sf_len_r;
            ADDR_SF_DELAY: reg_rdata = sf_delay_r;
            ADDR_SF_COUNT: reg_rdata = {8'd0, i_sf_count};
            ADDR_TIME_LO: reg_rdata = i_time[31:0];
            ADDR_TIME_HI: reg_rdata = {16'd0, time_hi_r};
            ADDR_FE_CTRL: begin
              reg_rdata = {19'd0, fe_cfg_r.power_log2, 2'd0, fe_cfg_r.dc_freeze, fe_cfg_r.dc_shift};
            end
            ADDR_FE_POWER: reg_rdata = i_fe_power;
            ADDR_FE_DC: reg_rdata = {i_fe_dc.im, i_fe_dc.re};
            ADDR_IRQ_STATUS: reg_rdata = APB_DATA_W'(irq_status_r);
            ADDR_IRQ_ENABLE: reg_rdata = APB_DATA_W'(irq_enable_r);
            ADDR_CARRIER_ACTIVE: reg_rdata = APB_DATA_W'(i_active);
            ADDR_REC_BASE: reg_rdata = rec_ring.base;
            ADDR_REC_SIZE: reg_rdata = {16'd0, rec_size_r};
            ADDR_REC_RD: reg_rdata = {16'd0, rec_rd_r};
            ADDR_REC_WR: reg_rdata = {16'd0, i_rec_wr};
            default: reg_rdata = '0;
          endcase
        end
      end
      AREA_LLR: begin
        case (llr_word)
          2'd0: reg_rdata = llr_ring[llr_carrier].base;
          2'd1: reg_rdata = APB_DATA_W'(llr_ring[llr_carrier].size);
          2'd2: reg_rdata = APB_DATA_W'(llr_ring[llr_carrier].rd);
          default: reg_rdata = APB_DATA_W'(i_llr_wr[llr_carrier]);
        endcase
      end
      AREA_UW: begin
        case (uw_word)
          3'd0, 3'd1, 3'd2, 3'd3: reg_rdata = uw_r[uw_entry].symbols[32*uw_word[1:0]+:32];
          3'd4: reg_rdata = {uw_r[uw_entry].threshold, 14'd0, uw_r[uw_entry].length};
          default: reg_rdata = '0;
        endcase
      end
      default: reg_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB TRANSFER
  // ---------------------------------------------------------------------------
  // A transfer starts on PSEL with no transfer under way, which is the setup
  // phase, or an access phase whose setup fell into reset.
  xfer_t xfer_r;
  logic pready_r;
  logic pslverr_r;
  logic [APB_DATA_W-1:0] prdata_r;
  logic win_req_r;
  logic win_write_r;
  logic reg_write_r;  // register write, in its access phase
  logic [APB_DATA_W-1:0] req_wdata_r;
  logic [3:0] req_strb_r;
  logic [APB_DATA_W-1:0] strb_mask;
  logic start;
  logic complete;

  assign start = i_psel && (xfer_r == XFER_IDLE);
  assign complete = i_psel && i_penable && pready_r;

  always_comb begin
    strb_mask = '0;
    for (int b = 0; b < 4; b++) begin
      strb_mask[8*b+:8] = {8{req_strb_r[b]}};
    end
  end

  // Address, data and strobes are taken in the setup phase, which APB holds
  // into the access phase. Every register write and window request is driven
  // from these flops, to keep the ports off the register bank.
  always_ff @(posedge i_clk) begin
    if (start) begin
      req_addr_r <= i_paddr[APB_ADDR_W-1:2];
    end
    if (start && i_pwrite) begin
      req_wdata_r <= i_pwdata;
      req_strb_r  <= i_pstrb;
    end else if (xfer_r == XFER_RMW && i_win.ack) begin
      req_wdata_r <= (i_win.rdata & ~strb_mask) | (req_wdata_r & strb_mask);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xfer_r <= XFER_IDLE;
      pready_r <= 1'b0;
      pslverr_r <= 1'b0;
      win_req_r <= 1'b0;
      win_write_r <= 1'b0;
      reg_write_r <= 1'b0;
    end else begin
      pready_r <= 1'b0;
      reg_write_r <= start && i_pwrite && area != AREA_NONE && area != AREA_WINDOW;
      case (xfer_r)
        XFER_IDLE: begin
          if (start) begin
            pslverr_r <= 1'b0;
            if (area == AREA_WINDOW && !(i_pwrite && switch_pending)) begin
              win_req_r <= 1'b1;
              if (!i_pwrite) begin
                win_write_r <= 1'b0;
                xfer_r <= XFER_WIN;
              end else if (i_pstrb == 4'hF) begin
                win_write_r <= 1'b1;
                xfer_r <= XFER_WIN;
              end else if (plan_area) begin
                win_write_r <= 1'b0;
                xfer_r <= XFER_RMW;
              end else begin
                // partial writes to the settings and segment windows are dropped
                win_req_r <= 1'b0;
                pready_r <= 1'b1;
                xfer_r <= XFER_DONE;
              end
            end else begin
              pready_r <= 1'b1;
              pslverr_r <= area == AREA_NONE || area == AREA_WINDOW;
              xfer_r <= XFER_DONE;
            end
          end
        end
        XFER_WIN: begin
          if (i_win.ack) begin
            win_req_r <= 1'b0;
            pready_r <= 1'b1;
            pslverr_r <= i_win.err;
            xfer_r <= XFER_DONE;
          end
        end
        XFER_RMW: begin
          if (i_win.ack) begin
            if (i_win.err) begin
              win_req_r <= 1'b0;
              pready_r <= 1'b1;
              pslverr_r <= 1'b1;
              xfer_r <= XFER_DONE;
            end else begin
              win_write_r <= 1'b1;
              xfer_r <= XFER_WIN;
            end
          end
        end
        default: begin
          if (complete || !i_psel) begin
            xfer_r <= XFER_IDLE;
          end else begin
            pready_r <= 1'b1;
          end
        end
      endcase
    end
  end

  // Read data is captured at the start of the transfer, together with the
  // TIME_HI latch, so TIME_LO and TIME_HI belong to one instant.
  always_ff @(posedge i_clk) begin
    if (start) begin
      prdata_r <= (area == AREA_WINDOW || i_pwrite) ? '0 : reg_rdata;
    end else if (xfer_r == XFER_WIN && i_win.ack) begin
      prdata_r <= (win_write_r || i_win.err) ? '0 : i_win.rdata;
    end
  end

  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r && pready_r;
  assign o_prdata  = pready_r ? prdata_r : '0;

  always_comb begin
    o_win.req   = win_req_r;
    o_win.write = win_write_r;
    o_win.addr  = req_addr_r;
    o_win.wdata = req_wdata_r;
  end

  // ---------------------------------------------------------------------------
  // REGISTER WRITES
  // ---------------------------------------------------------------------------
  logic global_write;
  logic clear_write;
  logic [2:0] clear_counter;
  logic [IRQ_W-1:0] irq_clear;

  assign global_write = reg_write_r && wr_area == AREA_GLOBAL;
  assign clear_write = global_write && wr_addr >= ADDR_CNT_FIRST;
  assign clear_counter = 3'((wr_addr - ADDR_CNT_FIRST) >> 2);
  assign irq_clear = (global_write && wr_addr == ADDR_IRQ_STATUS) ?
      IRQ_W'(req_wdata_r & strb_mask) : '0;



  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      sf_ext_r <= 1'b0;
      sf_len_r <= 32'h0001_0000;
      sf_delay_r <= 32'h0000_4000;
      switch_req_r <= 1'b0;
      fe_cfg_r <= '{dc_shift: 5'd21, dc_freeze: 1'b0, power_log2: 5'd12};
      irq_enable_r <= '0;
      time_hi_r <= '0;
      rec_base_r <= '0;
      rec_size_r <= '0;
      rec_rd_r <= '0;
      llr_base_r <= '0;
      llr_size_r <= '0;
      llr_rd_r <= '0;
      uw_r <= '0;
    end else begin
      switch_req_r <= 1'b0;
      if (start && !i_pwrite && area == AREA_GLOBAL && addr == ADDR_TIME_LO) begin
        time_hi_r <= i_time[47:32];
      end
      if (reg_write_r) begin
        case (wr_area)
          AREA_GLOBAL: begin
            case (wr_addr)
              ADDR_CTRL: begin
                if (req_strb_r[0]) begin
                  run_r <= req_wdata_r[0];
                  sf_ext_r <= req_wdata_r[1];
                end
              end
              ADDR_SF_LEN: sf_len_r <= merge_bytes(sf_len_r, req_wdata_r, req_strb_r);
              ADDR_SF_DELAY: sf_delay_r <= merge_bytes(sf_delay_r, req_wdata_r, req_strb_r);
              ADDR_PLAN_SWITCH: switch_req_r <= req_wdata_r[0] && req_strb_r[0] && !switch_pending;
              ADDR_FE_CTRL: begin
                if (req_strb_r[0]) begin
                  fe_cfg_r.dc_shift  <= req_wdata_r[4:0];
                  fe_cfg_r.dc_freeze <= req_wdata_r[5];
                end
                if (req_strb_r[1]) begin
                  fe_cfg_r.power_log2 <= req_wdata_r[12:8];
                end
              end
              ADDR_IRQ_ENABLE: begin
                irq_enable_r <=
                    IRQ_W'(merge_bytes(APB_DATA_W'(irq_enable_r), req_wdata_r, req_strb_r));
              end
              ADDR_REC_BASE: begin
                rec_base_r <= (rec_base_r & ~strb_mask[AXI_ADDR_W-1:REC_ALIGN_W]) |
                    (req_wdata_r[AXI_ADDR_W-1:REC_ALIGN_W] & strb_mask[AXI_ADDR_W-1:REC_ALIGN_W]);
              end
              ADDR_REC_SIZE: begin
                rec_size_r <= 16'(merge_bytes({16'd0, rec_size_r}, req_wdata_r, req_strb_r));
              end
              ADDR_REC_RD: begin
                rec_rd_r <= 16'(merge_bytes({16'd0, rec_rd_r}, req_wdata_r, req_strb_r));
              end
              default: ;
            endcase
          end
          // Each register merges its own bytes, so no word is read back
          // through the carrier or entry select.
          AREA_LLR: begin
            for (int c = 0; c < NUM_CARRIERS; c++) begin
              if (wr_llr_carrier == carrier_t'(c)) begin
                case (wr_llr_word)
                  2'd0: begin
                    llr_base_r[c] <= (llr_base_r[c] & ~strb_mask[AXI_ADDR_W-1:LLR_ALIGN_W]) |
                        (req_wdata_r[AXI_ADDR_W-1:LLR_ALIGN_W] &
                         strb_mask[AXI_ADDR_W-1:LLR_ALIGN_W]);
                  end
                  2'd1: begin
                    llr_size_r[c] <= (llr_size_r[c] & ~strb_mask[RING_OFS_W-1:LLR_ALIGN_W]) |
                        (req_wdata_r[RING_OFS_W-1:LLR_ALIGN_W] &
                         strb_mask[RING_OFS_W-1:LLR_ALIGN_W]);
                  end
                  2'd2: begin
                    llr_rd_r[c] <= (llr_rd_r[c] & ~strb_mask[RING_OFS_W-1:LLR_ALIGN_W]) |
                        (req_wdata_r[RING_OFS_W-1:LLR_ALIGN_W] &
                         strb_mask[RING_OFS_W-1:LLR_ALIGN_W]);
                  end
                  default: ;
                endcase
              end
            end
          end
          AREA_UW: begin
            for (int u = 0; u < UW_ENTRIES; u++) begin
              if (wr_uw_entry == UW_IDX_W'(u)) begin
                for (int w = 0; w < 4; w++) begin
                  if (wr_uw_word == 3'(w)) begin
                    uw_r[u].symbols[32*w+:32] <=
                        merge_bytes(uw_r[u].symbols[32*w+:32], req_wdata_r, req_strb_r);
                  end
                end
                if (wr_uw_word == 3'd4) begin
                  if (req_strb_r[0]) begin
                    uw_r[u].length <= uw_len_t'(req_wdata_r[1:0]);
                  end
                  if (req_strb_r[2]) begin
                    uw_r[u].threshold[7:0] <= req_wdata_r[23:16];
                  end
                  if (req_strb_r[3]) begin
                    uw_r[u].threshold[15:8] <= req_wdata_r[31:24];
                  end
                end
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INTERRUPTS AND COUNTERS
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_status_nxt;

  assign irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        count_r[k] <= '0;
      end
    end else begin
      irq_status_r <= irq_status_nxt;
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (clear_write && clear_counter == 3'(k)) begin
          count_r[k] <= CNT_W'(count_event[k]);
        end else if (count_event[k] && count_r[k] != '1) begin
          count_r[k] <= count_r[k] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RUNNING
  // ---------------------------------------------------------------------------
  // sd_btp shows superframe number 2^24 - 1 from RUN until the first
  // superframe starts, so the first other value marks the start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_seen_r <= 1'b0;
      running_r  <= 1'b0;
    end else begin
      run_seen_r <= run_r;
      if (!run_r) begin
        running_r <= 1'b0;
      end else if (run_seen_r && i_sf_count != '1) begin
        running_r <= 1'b1;
      end
    end
  end

  assign o_run = run_r;
  assign o_sf_ext = sf_ext_r;
  assign o_sf_len = sf_len_r;
  assign o_sf_delay = sf_delay_r;
  assign o_switch_req = switch_req_r;
  assign o_fe_cfg = fe_cfg_r;
  assign o_uw_table = uw_r;
  assign o_llr_ring = llr_ring;
  assign o_rec_ring = rec_ring;
  assign o_irq = |(irq_status_r & irq_enable_r);

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // APB: an access phase follows its setup phase with the same transfer
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  // PREADY only in an access phase, and an access finishes within 12 clocks
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |-> ##[1:12] o_pready);

  // request stage: a register write lands in the access phase of its own
  // transfer, with the address, direction, data and strobes of its setup
  // phase, and is answered without error
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reg_write_r |-> i_psel && i_penable && i_pwrite && o_pready && !o_pslverr);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reg_write_r |-> req_addr_r == i_paddr[APB_ADDR_W-1:2] && req_wdata_r == i_pwdata &&
      req_strb_r == i_pstrb);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reg_write_r |=> !reg_write_r);

  // the request holds from its setup phase until the transfer ends
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xfer_r != XFER_IDLE && !$past(
      start
  ) |-> $stable(
      req_addr_r
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_win.req |-> o_win.addr == i_paddr[APB_ADDR_W-1:2]);
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_win.req && o_win.write && xfer_r == XFER_WIN && i_pstrb == 4'hF |-> o_win.wdata == i_pwdata);

  // no window write while a switch is pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && i_pwrite && area == AREA_WINDOW && switch_pending |=> !o_win.req);

  // no switch request from a write whose access phase finds one pending
  assert property (@(posedge i_clk) disable iff (!i_rst_n) switch_pending |=> !o_switch_req);

  // window: a request holds its fields until acknowledged, and an
  // acknowledge only answers a request
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_win.req && !i_win.ack |=> o_win.req && $stable(
      o_win.addr
  ) && $stable(
      o_win.write
  ) && $stable(
      o_win.wdata
  ));
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win.ack |-> o_win.req);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win.ack |=> !o_win.req || xfer_r == XFER_WIN);
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win.req |-> ##[0:8] i_win.ack);

  // events: the pending late corrections fit their count, and a detection or
  // drop comes only with its record
  a_late_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_total <= (LATE_W + 1)'(2 ** LATE_W));
  a_missed_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_detected || i_dropped |-> i_rec_written && !(i_detected && i_dropped));

  // a status bit only falls by its own clearing write
  for (genvar b = 0; b < IRQ_W; b++) begin : g_irq
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        irq_status_r[b] && !irq_clear[b] |=> irq_status_r[b]);
  end
`endif

endmodule
