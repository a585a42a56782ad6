module tb;
  import sd_pkg::*;

  localparam longint WATCHDOG = 400_000;
  localparam logic [15:0] REG_CTRL = 16'h004;
  localparam logic [15:0] REG_STATUS = 16'h008;
  localparam logic [15:0] REG_SF_LEN = 16'h00C;
  localparam logic [15:0] REG_SF_DELAY = 16'h010;
  localparam logic [15:0] REG_SF_COUNT = 16'h014;
  localparam logic [15:0] REG_PLAN_SWITCH = 16'h018;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h030;
  localparam logic [15:0] REG_CNT_PLAN_ERROR = 16'h05C;
  localparam logic [15:0] REG_SEGMENT = 16'hC00;
  localparam logic [15:0] REG_PLAN = 16'h2000;
  localparam int unsigned SF_DELAY = 20_000;
  localparam longint BANK_LEAD = 16_384;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT: sd_regs and sd_btp joined as in sd_bdm, lanes idle
  // ---------------------------------------------------------------------------
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [APB_DATA_W-1:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic sf_strobe = 1'b0;

  logic run;
  logic sf_ext;
  logic [31:0] sf_len;
  logic [31:0] sf_delay;
  logic switch_req;
  fe_cfg_t fe_cfg;
  uw_entry_t [UW_ENTRIES-1:0] uw_table;
  llr_ring_cfg_t [NUM_CARRIERS-1:0] llr_ring;
  rec_ring_cfg_t rec_ring;
  win_req_t win_req;
  win_rsp_t win_rsp;
  open_req_t [NUM_LANES-1:0] open_req;
  logic [NUM_CARRIERS-1:0] feed;
  logic [NUM_CARRIERS-1:0] active;
  ticket_t ticket;
  time_t now;
  logic [SF_W-1:0] sf_count;
  logic bank;
  logic switch_pending;
  logic busy;
  logic plan_error;
  logic plan_switched;
  logic irq;

  sd_btp u_btp (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run           (run),
      .i_sf_ext        (sf_ext),
      .i_sf_len        (sf_len),
      .i_sf_delay      (sf_delay),
      .i_sf_strobe     (sf_strobe),
      .i_switch_req    (switch_req),
      .i_win           (win_req),
      .o_win           (win_rsp),
      .i_uw_table      (uw_table),
      .i_note          ('0),
      .i_end           ('0),
      .i_seq_busy      ('0),
      .o_open          (open_req),
      .o_feed          (feed),
      .o_active        (active),
      .o_ticket        (ticket),
      .o_time          (now),
      .o_sf_count      (sf_count),
      .o_bank          (bank),
      .o_switch_pending(switch_pending),
      .o_busy          (busy),
      .o_plan_error    (plan_error),
      .o_plan_switched (plan_switched)
  );

  sd_regs u_regs (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_run           (run),
      .o_sf_ext        (sf_ext),
      .o_sf_len        (sf_len),
      .o_sf_delay      (sf_delay),
      .o_switch_req    (switch_req),
      .o_fe_cfg        (fe_cfg),
      .o_uw_table      (uw_table),
      .o_llr_ring      (llr_ring),
      .o_rec_ring      (rec_ring),
      .o_win           (win_req),
      .i_win           (win_rsp),
      .i_dma_idle      (1'b1),
      .i_plan_busy     (busy),
      .i_bank          (bank),
      .i_switch_pending(switch_pending),
      .i_sf_count      (sf_count),
      .i_time          (now),
      .i_fe_power      ('0),
      .i_fe_dc         ('0),
      .i_active        (active),
      .i_llr_wr        ('0),
      .i_rec_wr        ('0),
      .i_rec_written   (1'b0),
      .i_rec_ring_full (1'b0),
      .i_detected      (1'b0),
      .i_dropped       (1'b0),
      .i_bus_error     (1'b0),
      .i_plan_switched (plan_switched),
      .i_plan_error    (plan_error),
      .i_power_ready   (1'b0),
      .i_late_corr     ('0),
      .o_irq           (irq)
  );

  int errors = 0;
  longint cycle = 0;  // clock number, counted at each rising edge
  longint watchdog = WATCHDOG;

  function void fail(string msg);
    errors++;
    $display("ERROR %0t %s", $time, msg);
    if (errors > 30) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (cycle > watchdog) $fatal(1, "watchdog");
  end

  // clock of each superframe start, as the count shows it
  longint sf_start[int];
  logic [SF_W-1:0] sf_count_q = '0;
  always @(posedge clk) begin
    if (rst_n && sf_count != sf_count_q && sf_count != '1) sf_start[int'(sf_count)] = cycle;
    sf_count_q <= sf_count;
  end

  // clocks in which the active bank changed, which STATUS.BANK shows from
  // its setup phase on
  longint bank_changes  [$];
  logic   bank_q = 1'b0;
  always @(negedge clk) begin
    if (rst_n && bank !== bank_q) bank_changes.push_back(cycle + 1);
    bank_q = bank;
  end

  // ---------------------------------------------------------------------------
  // APB MASTER
  // ---------------------------------------------------------------------------
  // Signals change after the falling edge, so a transfer started right after
  // the previous one returns has its setup phase in the clock after that
  // access phase. access_clock is the clock of the last access phase.
  longint access_clock;

  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     input int gap = 1);
    repeat (gap - 1) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    for (int w = 0; !pready; w++) begin
      if (w > 12) begin
        fail($sformatf("no PREADY for %h", address));
        break;
      end
      @(negedge clk);
      #1;
    end
    access_clock = cycle + 1;
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] address, input logic [31:0] data,
                    input bit expect_err = 1'b0, input int gap = 1);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, address, data, 4'hF, rdata, err, gap);
    if (err !== expect_err) fail($sformatf("write %h: PSLVERR %b", address, err));
  endtask

  task automatic rd(input logic [15:0] address, output logic [31:0] data, input int gap = 1);
    logic err;
    apb(1'b0, address, 32'h0, 4'h0, data, err, gap);
    if (err) fail($sformatf("read %h: PSLVERR", address));
  endtask

  // write with its access phase in the given clock
  task automatic wr_at(input logic [15:0] address, input logic [31:0] data, input longint clock);
    while (cycle + 2 < clock) @(negedge clk);
    wr(address, data);
    if (access_clock != clock) begin
      fail($sformatf("write %h: access phase in clock %0d, wanted %0d", address, access_clock, clock
           ));
    end
  endtask

  // strobe high in the given clock
  task automatic strobe_at(input longint clock);
    while (cycle + 1 < clock) @(negedge clk);
    sf_strobe = 1'b1;
    @(negedge clk);
    sf_strobe = 1'b0;
  endtask

  task automatic reset_block();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    sf_start.delete();
  endtask

  // ---------------------------------------------------------------------------
  // STROBES AND RUN
  // ---------------------------------------------------------------------------
  // A strobe is taken from clock w + 1 of the write that sets RUN up to
  // clock w of the write that clears it, and never in internal mode.
  task automatic test_strobe_run();
    logic [31:0] data;
    longint w;
    longint taken;
    reset_block();
    wr(REG_SF_DELAY, SF_DELAY);
    wr(REG_CTRL, 32'h2);
    // strobes with RUN clear
    repeat (3) begin
      strobe_at(cycle + 5);
    end
    rd(REG_SF_COUNT, data);
    if (data !== 32'h0) fail($sformatf("SF_COUNT %h after strobes with RUN clear", data));

    // a strobe in the access phase of the write that sets RUN is ignored
    fork
      wr(REG_CTRL, 32'h3);
      begin
        // access phase: second clock of the transfer
        @(negedge clk);
        sf_strobe = 1'b1;
        @(negedge clk);
        sf_strobe = 1'b0;
      end
    join
    w = access_clock;
    taken = w + 100;
    strobe_at(taken);
    while (cycle < taken + SF_DELAY + 10) @(negedge clk);
    if (!sf_start.exists(0) || sf_start[0] != taken + SF_DELAY) begin
      fail($sformatf("superframe 0 at %0d, expected %0d (strobe in clock w ignored)",
                     sf_start.exists(0) ? sf_start[0] : -1, taken + SF_DELAY));
    end
    rd(REG_CNT_PLAN_ERROR, data);
    if (data !== 32'h0) fail($sformatf("CNT_PLAN_ERROR %0d after ignored strobes", data));

    // a strobe in clock w + 1 of the clearing write is ignored
    wr(REG_CTRL, 32'h2);
    strobe_at(access_clock + 1);
    repeat (SF_DELAY + 10) @(negedge clk);
    rd(REG_SF_COUNT, data);
    if (data !== 32'h0) fail($sformatf("SF_COUNT %h after a strobe with RUN cleared", data));

    // a strobe in clock w + 1 of the write that sets RUN is taken
    sf_start.delete();
    wr(REG_CTRL, 32'h3);
    taken = access_clock + 1;
    strobe_at(taken);
    while (cycle < taken + SF_DELAY + 10) @(negedge clk);
    if (!sf_start.exists(0) || sf_start[0] != taken + SF_DELAY) begin
      fail($sformatf("superframe 0 at %0d, expected %0d (strobe in clock w + 1 taken)",
                     sf_start.exists(0) ? sf_start[0] : -1, taken + SF_DELAY));
    end

    // internal mode: strobes are ignored and not counted
    wr(REG_CTRL, 32'h0);
    wr(REG_CTRL, 32'h1);
    repeat (4) strobe_at(cycle + 1000);
    rd(REG_CNT_PLAN_ERROR, data);
    if (data !== 32'h0) fail($sformatf("CNT_PLAN_ERROR %0d after strobes in internal mode", data));
    wr(REG_CTRL, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // PLAN SWITCH WHILE RUN IS CLEAR
  // ---------------------------------------------------------------------------
  // STATUS and IRQ_STATUS read with their setup phase in clock w + gap of
  // the PLAN_SWITCH write.
  task automatic test_idle_switch();
    logic [31:0] data;
    logic expected_bank;
    reset_block();
    expected_bank = 1'b0;
    for (int gap = 1; gap <= 5; gap++) begin
      logic [31:0] status;
      logic [31:0] irq_status;
      wr(REG_IRQ_STATUS, 32'h3FF);
      wr(REG_PLAN_SWITCH, 32'h1);
      rd(REG_STATUS, status, gap);
      expected_bank = !expected_bank;
      if (gap <= 2) begin
        if (!status[2] || status[1] != !expected_bank) begin
          fail($sformatf("STATUS %h at w + %0d: pending and the old bank expected", status, gap));
        end
      end else if (status[2] || status[1] != expected_bank) begin
        fail($sformatf("STATUS %h at w + %0d: the new bank expected", status, gap));
      end
      wr(REG_IRQ_STATUS, 32'h3FF);
      wr(REG_PLAN_SWITCH, 32'h1);
      rd(REG_IRQ_STATUS, irq_status, gap + 1);
      expected_bank = !expected_bank;
      if (irq_status[2] != (gap + 1 >= 4)) begin
        fail($sformatf("IRQ_STATUS %h at w + %0d", irq_status, gap + 1));
      end
      rd(REG_STATUS, status);
      if (status[1] != expected_bank) fail("bank after the second switch");
    end

    // window writes with their setup phase in clock w + gap
    for (int gap = 1; gap <= 4; gap++) begin
      logic [31:0] value;
      value = 32'h0000_1000 + gap;
      wr(REG_PLAN_SWITCH, 32'h1);
      wr(REG_SEGMENT + 16'(4 * gap), value, gap <= 2, gap);
      rd(REG_SEGMENT + 16'(4 * gap), data, 4);
      if (gap <= 2 && data !== 32'h0) fail($sformatf("refused write at w + %0d landed", gap));
      if (gap > 2 && data !== value) fail($sformatf("write at w + %0d lost: %h", gap, data));
    end
  endtask

  // ---------------------------------------------------------------------------
  // PLAN SWITCH WHILE RUNNING, RUN CLEARED WITH A SWITCH PENDING
  // ---------------------------------------------------------------------------
  task automatic test_run_switch();
    logic [31:0] data;
    reset_block();
    wr(REG_CTRL, 32'h1);
    wr(REG_PLAN_SWITCH, 32'h1);
    rd(REG_STATUS, data);
    if (!data[2] || data[1]) fail($sformatf("STATUS %h at w + 1 while running", data));
    wr(REG_SEGMENT, 32'h1, 1'b1);
    wr(REG_PLAN, 32'h1, 1'b1);
    rd(REG_STATUS, data, 100);
    if (!data[2] || data[1]) fail($sformatf("STATUS %h while the switch waits", data));

    // RUN cleared with the switch pending: switch in clock w + 2
    for (int gap = 1; gap <= 3; gap++) begin
      logic old_bank;
      rd(REG_STATUS, data);
      old_bank = data[1];
      if (!data[2]) fail("no switch pending before RUN is cleared");
      wr(REG_CTRL, 32'h0);
      rd(REG_STATUS, data, gap);
      if (gap < 2 && (!data[2] || data[1] != old_bank)) begin
        fail($sformatf("STATUS %h at w + %0d of the clearing write", data, gap));
      end
      if (gap >= 2 && (data[2] || data[1] == old_bank)) begin
        fail($sformatf("STATUS %h at w + %0d of the clearing write, switch expected", data, gap));
      end
      wr(REG_CTRL, 32'h1);
      wr(REG_PLAN_SWITCH, 32'h1);
    end
    wr(REG_CTRL, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // SECOND PLAN_SWITCH WRITE
  // ---------------------------------------------------------------------------
  // A second PLAN_SWITCH write whose access phase a lies in the pending span
  // of the first (a STATUS read set up in a would show SWITCH_PENDING) has no
  // effect. From the clock of the switch on, a write switches again. Every
  // second write is followed at once by a STATUS read set up in a + 1, and
  // each switch clock gets a STATUS read of its own where the bus is free. The
  // decisions are BANK_LEAD clocks before each start, at RUN plus a multiple
  // of SF_LEN or at a strobe plus SF_DELAY - BANK_LEAD.
  localparam longint SWITCH_AHEAD = 200;  // first write ahead of a decision
  localparam longint LAST_SPACING = SWITCH_AHEAD + BANK_LEAD + 3;  // three clocks past the switch

  longint decision_base;
  longint decision_period;
  int pairs_run = 0;
  int switch_reads = 0;  // STATUS reads set up in a switch clock

  `include "sd_tb_decision.svh"

  // STATUS set up in the clock of a switch shows the bank it made and no
  // switch pending
  task automatic rd_switch_clock(input longint clock, input logic bank, input string what);
    logic [31:0] status;
    while (cycle + 1 < clock) @(negedge clk);
    rd(REG_STATUS, status);
    if (access_clock != clock + 1) begin
      fail($sformatf(
           "%s: STATUS read set up in clock %0d, wanted the switch clock %0d",
           what,
           access_clock - 1,
           clock
           ));
    end else if (status[2] || status[1] != bank) begin
      fail($sformatf("%s: STATUS %h set up in the switch clock %0d", what, status, clock));
    end
    switch_reads++;
  endtask

  task automatic check_bank_changes(input longint expected[$], input string what);
    bit same;
    same = bank_changes.size() == expected.size();
    foreach (expected[i]) if (same && bank_changes[i] != expected[i]) same = 0;
    if (!same) fail($sformatf("%s: switches at %p, expected %p", what, bank_changes, expected));
  endtask

  // First write `ahead` clocks before a decision, or with RUN clear at once,
  // and the second write `spacing` clocks after it.
  task automatic write_pair(input bit running, input int ahead, input int spacing);
    logic [31:0] status;
    logic old_bank;
    longint first;
    longint second;
    longint switch_at;
    longint expected[$];
    bit again;
    string what;
    rd(REG_STATUS, status);
    old_bank = status[1];
    if (status[2]) fail("a switch is pending before the first write");
    first = running ? next_decision(cycle + ahead + 8) - ahead : cycle + 3;
    switch_at = running ? next_decision(first + 2) + BANK_LEAD : first + 3;
    second = first + spacing;
    again = second >= switch_at;
    what = $sformatf(
        "%s, first write %0d before the decision, second %0d later",
        running ? "running" : "RUN clear",
        ahead,
        spacing
    );
    expected.push_back(switch_at);
    if (again) expected.push_back(running ? next_decision(second + 2) + BANK_LEAD : second + 3);
    bank_changes.delete();
    wr_at(REG_PLAN_SWITCH, 32'h1, first);
    if (second >= switch_at + 3) rd_switch_clock(switch_at, !old_bank, what);
    wr_at(REG_PLAN_SWITCH, 32'h1, second);
    rd(REG_STATUS, status);
    if (status[2] != (again || second + 1 < switch_at) ||
        status[1] != (second + 1 >= switch_at ? !old_bank : old_bank)) begin
      fail($sformatf("%s: STATUS %h in clock %0d", what, status, second + 1));
    end

    // No read fits in the switch clock when a lies from two clocks before it
    // to two after it, and at one before it the read in a + 1 is that read.
    if (second + 3 <= switch_at) rd_switch_clock(switch_at, !old_bank, what);
    if (again) rd_switch_clock(expected[1], old_bank, what);
    while (cycle < expected[$] + 4) @(negedge clk);
    rd(REG_STATUS, status);
    if (status[2] || status[1] != (again ? old_bank : !old_bank)) begin
      fail($sformatf("%s: STATUS %h after the switches", what, status));
    end
    check_bank_changes(expected, what);
    pairs_run++;
  endtask

  // +shard=K +shards=N runs the K-th of N equal parts of the running spacings
  // from 2 to LAST_SPACING, and without them every spacing. The RUN-clear
  // pairs come first in every shard.
  task automatic test_switch_again(input bit external);
    int shard;
    int shards;
    longint spacings;
    longint first_spacing;
    longint last_spacing;
    if (!$value$plusargs("shard=%d", shard)) shard = 1;
    if (!$value$plusargs("shards=%d", shards)) shards = 1;
    if (shards < 1 || shard < 1 || shard > shards) $fatal(1, "shard %0d of %0d", shard, shards);
    spacings = LAST_SPACING - 1;
    first_spacing = 2 + longint'(shard - 1) * spacings / shards;
    last_spacing = 1 + longint'(shard) * spacings / shards;

    watchdog = 12_000_000;
    reset_block();
    wr(REG_SF_LEN, 32'(BANK_LEAD));
    wr(REG_SF_DELAY, SF_DELAY);

    // RUN clear, SF_EXT as in the run: the switch in clock w + 3
    if (external) wr(REG_CTRL, 32'h2);
    for (int spacing = 2; spacing <= 6; spacing++) write_pair(1'b0, 0, spacing);

    // running
    wr(REG_CTRL, external ? 32'h3 : 32'h1);
    decision_base   = access_clock + 1;
    decision_period = external ? SF_DELAY : BANK_LEAD;
    if (external) begin
      decision_base += 10 + SF_DELAY - BANK_LEAD;
      fork
        begin
          longint next_strobe;
          next_strobe = access_clock + 11;
          forever begin
            strobe_at(next_strobe);
            next_strobe += SF_DELAY;
          end
        end
      join_none
    end

    // at most four decision periods per pair
    watchdog = cycle + (last_spacing - first_spacing + 5) * 4 * decision_period;
    for (longint spacing = first_spacing; spacing <= last_spacing; spacing++) begin
      write_pair(1'b1, int'(SWITCH_AHEAD), int'(spacing));
    end
    $display("switch_again: shard %0d of %0d, running spacings %0d to %0d, %0d write pairs", shard,
             shards, first_spacing, last_spacing, pairs_run);
    $display("switch_again: %0d further STATUS reads set up in a switch clock", switch_reads);
    if (pairs_run != 5 + last_spacing - first_spacing + 1) begin
      fail($sformatf(
           "%0d write pairs run, expected %0d", pairs_run, 5 + last_spacing - first_spacing + 1));
    end
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs_btp";
    case (test_name)
      "regs_btp": begin
        test_strobe_run();
        test_idle_switch();
        test_run_switch();
      end
      "switch_again": test_switch_again(1'b0);
      "switch_again_ext": test_switch_again(1'b1);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (5) @(negedge clk);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
