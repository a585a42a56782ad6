module tb;
  import sd_pkg::*;

  localparam int unsigned WATCHDOG = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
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
  win_rsp_t win_rsp = '0;
  logic dma_idle = 1'b1;
  logic plan_busy = 1'b0;
  logic bank_in = 1'b0;
  logic switch_pending = 1'b0;
  logic [SF_W-1:0] sf_count = '0;
  time_t time_in = '0;
  logic [31:0] fe_power = '0;
  cplx_t fe_dc = '0;
  logic [NUM_CARRIERS-1:0] active_in = '0;
  logic [NUM_CARRIERS-1:0][RING_OFS_W-1:0] llr_wr = '0;
  logic [15:0] rec_wr = '0;
  logic irq;

  typedef struct packed {
    logic rec_written;
    logic rec_ring_full;
    logic detected;
    logic dropped;
    logic bus_error;
    logic plan_switched;
    logic plan_error;
    logic power_ready;
    logic [NUM_LANES-1:0] late_corr;
  } sources_t;

  sources_t sources = '0;

  sd_regs u_dut (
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
      .o_win           (win),
      .i_win           (win_rsp),
      .i_dma_idle      (dma_idle),
      .i_plan_busy     (plan_busy),
      .i_bank          (bank_in),
      .i_switch_pending(switch_pending),
      .i_sf_count      (sf_count),
      .i_time          (time_in),
      .i_fe_power      (fe_power),
      .i_fe_dc         (fe_dc),
      .i_active        (active_in),
      .i_llr_wr        (llr_wr),
      .i_rec_wr        (rec_wr),
      .i_rec_written   (sources.rec_written),
      .i_rec_ring_full (sources.rec_ring_full),
      .i_detected      (sources.detected),
      .i_dropped       (sources.dropped),
      .i_bus_error     (sources.bus_error),
      .i_plan_switched (sources.plan_switched),
      .i_plan_error    (sources.plan_error),
      .i_power_ready   (sources.power_ready),
      .i_late_corr     (sources.late_corr),
      .o_irq           (irq)
  );

  int errors = 0;
  longint cycles = 0;

  function void fail(string msg);
    errors++;
    $display("ERROR %0t %s", $time, msg);
    if (errors > 30) $fatal(1, "too many errors");
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) $fatal(1, "watchdog");
    time_in <= time_in + 1'b1;
  end

  // sd_btp shows superframe 2^24 - 1 from RUN until the first superframe
  logic run_prev = 1'b0;
  always @(posedge clk) begin
    run_prev <= run;
    if (run && !run_prev) sf_count <= '1;
  end

  // reset value of PREADY
  always @(posedge clk) begin
    #1;
    if (!rst_n && pready) fail("PREADY high in reset");
  end

  // ---------------------------------------------------------------------------
  // EVENT REFERENCE
  // ---------------------------------------------------------------------------
  // Late corrections are owed to their counter and paid at one per clock.
  // Status bits and counters are numbered as in the register map.
  int late_owed = 0;

  function automatic int late_sum(sources_t s, int owed);
    return owed + int'(s.late_corr[0]) + int'(s.late_corr[1]);
  endfunction

  function automatic logic [9:0] status_of(sources_t s, int owed);
    logic [9:0] bits;
    bits = '0;
    bits[0] = s.rec_written;
    bits[1] = s.rec_ring_full;
    bits[2] = s.plan_switched;
    bits[3] = s.plan_error;
    bits[4] = s.dropped;
    bits[5] = s.bus_error;
    bits[6] = s.power_ready;
    bits[7] = late_sum(s, owed) > 0;
    bits[8] = s.rec_written && !s.detected && !s.dropped;
    bits[9] = s.detected;
    return bits;
  endfunction

  function automatic logic [5:0] counted_of(sources_t s, int owed);
    logic [9:0] bits;
    bits = status_of(s, owed);
    return {bits[5], bits[7], bits[3], bits[4], bits[8], bits[9]};
  endfunction

  // Legal sources: a detection or drop only with its record, never both, and
  // at most four late corrections in a clock, counting those still owed.
  function automatic sources_t random_sources(int owed);
    sources_t s;
    s = sources_t'($urandom);
    if (!s.rec_written) begin
      s.detected = 1'b0;
      s.dropped  = 1'b0;
    end else if (s.detected && s.dropped) begin
      s.detected = $urandom_range(1);
      s.dropped  = !s.detected;
    end
    if (late_sum(s, owed) > 4) s.late_corr = '0;
    return s;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) late_owed <= 0;
    else if (late_sum(sources, late_owed) > 0) late_owed <= late_sum(sources, late_owed) - 1;
  end

  // While watched, the counters and status follow the reference in every
  // clock. The watch starts with both cleared and stops before a clearing
  // write.
  bit watch = 1'b0;
  int watch_count[6];
  logic [9:0] watch_status;

  task automatic watch_start();
    for (int k = 0; k < 6; k++) watch_count[k] = 0;
    watch_status = '0;
    watch = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n && watch) begin
      logic [5:0] counted;
      counted = counted_of(sources, late_owed);
      watch_status |= status_of(sources, late_owed);
      for (int k = 0; k < 6; k++) watch_count[k] += int'(counted[k]);
    end
  end

  always @(negedge clk) begin
    if (rst_n && watch) begin
      for (int k = 0; k < 6; k++) begin
        if (u_dut.count_r[k] !== 32'(watch_count[k])) begin
          fail($sformatf("counter %0d = %0d, reference %0d", k, u_dut.count_r[k], watch_count[k]));
        end
      end
      if (u_dut.irq_status_r !== watch_status) begin
        fail($sformatf("status %h, reference %h", u_dut.irq_status_r, watch_status));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOW RESPONDER (stands in for sd_btp)
  // ---------------------------------------------------------------------------
  logic [31:0] window_mem[int unsigned];
  bit window_lock = 1'b0;
  int window_writes = 0;
  logic [31:0] last_window_wdata;
  logic [15:0] last_window_addr;
  int max_wait = 6;

  initial begin
    forever begin
      @(negedge clk);
      win_rsp = '0;
      if (rst_n && win.req) begin
        int delay;
        bit is_write;
        logic [15:0] a;
        logic [31:0] d;
        delay = $urandom_range(max_wait);
        is_write = win.write;
        a = {win.addr, 2'b00};
        d = win.wdata;
        repeat (delay) begin
          @(negedge clk);
          if (!rst_n) break;
          if (!win.req || win.write != is_write || {win.addr, 2'b00} != a || win.wdata != d) begin
            fail("window request changed while waiting");
          end
        end
        if (!rst_n) continue;
        win_rsp.ack = 1'b1;
        if (is_write) begin
          win_rsp.err = window_lock;
          if (!window_lock) begin
            window_mem[a] = d;
            window_writes++;
            last_window_wdata = d;
            last_window_addr  = a;
          end
        end else begin
          win_rsp.rdata = window_mem.exists(a) ? window_mem[a] : 32'h0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB MASTER
  // ---------------------------------------------------------------------------
  int wait_states;

  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    wait_states = 0;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
      wait_states++;
      if (wait_states > 12) begin
        fail($sformatf("no PREADY for %h", address));
        break;
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] address, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, address, data, strb, rdata, err);
    if (err !== expect_err) fail($sformatf("write %h: PSLVERR %b", address, err));
  endtask

  task automatic rd(input logic [15:0] address, output logic [31:0] data,
                    input bit expect_err = 1'b0);
    logic err;
    apb(1'b0, address, 32'h0, 4'h0, data, err);
    if (err !== expect_err) fail($sformatf("read %h: PSLVERR %b", address, err));
  endtask

  task automatic check(input logic [15:0] address, input logic [31:0] expected,
                       input string what = "");
    logic [31:0] data;
    rd(address, data);
    if (data !== expected)
      fail($sformatf("read %h = %h, expected %h %s", address, data, expected, what));
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER MAP MODEL
  // ---------------------------------------------------------------------------
  typedef enum {
    ACC_RW,
    ACC_RO,
    ACC_WO,
    ACC_W1C,
    ACC_RC
  } access_t;

  typedef struct {
    logic [15:0] address;
    access_t access;
    logic [31:0] reset;
    logic [31:0] mask;  // writable or defined bits
  } reg_def_t;

  reg_def_t map[$];
  logic [31:0] shadow[int unsigned];

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return value;
  endfunction

  function void build_map();
    map.push_back('{16'h000, ACC_RO, 32'h5344_0100, 32'hFFFF_FFFF});
    map.push_back('{16'h004, ACC_RW, 32'h0, 32'h0000_0003});
    map.push_back('{16'h00C, ACC_RW, 32'h0001_0000, 32'hFFFF_FFFF});
    map.push_back('{16'h010, ACC_RW, 32'h0000_4000, 32'hFFFF_FFFF});
    map.push_back('{16'h018, ACC_WO, 32'h0, 32'h0});
    map.push_back('{16'h024, ACC_RW, 32'h0000_0C15, 32'h0000_1F3F});
    map.push_back('{16'h034, ACC_RW, 32'h0, 32'h0000_03FF});
    map.push_back('{16'h040, ACC_RW, 32'h0, 32'hFFFF_FFE0});
    map.push_back('{16'h044, ACC_RW, 32'h0, 32'h0000_FFFF});
    map.push_back('{16'h048, ACC_RW, 32'h0, 32'h0000_FFFF});
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      map.push_back('{16'h100 + 16'(16 * c), ACC_RW, 32'h0, 32'hFFFF_FFF8});
      map.push_back('{16'h104 + 16'(16 * c), ACC_RW, 32'h0, 32'h00FF_FFF8});
      map.push_back('{16'h108 + 16'(16 * c), ACC_RW, 32'h0, 32'h00FF_FFF8});
    end
    for (int u = 0; u < UW_ENTRIES; u++) begin
      for (int w = 0; w < 4; w++) begin
        map.push_back('{16'h400 + 16'(32 * u + 4 * w), ACC_RW, 32'h0, 32'hFFFF_FFFF});
      end
      map.push_back('{16'h410 + 16'(32 * u), ACC_RW, 32'h0, 32'hFFFF_0003});
      for (int w = 5; w < 8; w++) begin
        map.push_back('{16'h400 + 16'(32 * u + 4 * w), ACC_RW, 32'h0, 32'h0});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // OUTPUT CHECK
  // ---------------------------------------------------------------------------
  task automatic check_outputs();
    if (run !== shadow[16'h004][0] || sf_ext !== shadow[16'h004][1]) fail("CTRL outputs");
    if (sf_len !== shadow[16'h00C]) fail("SF_LEN output");
    if (sf_delay !== shadow[16'h010]) fail("SF_DELAY output");
    if (fe_cfg.dc_shift !== shadow[16'h024][4:0] || fe_cfg.dc_freeze !== shadow[16'h024][5] ||
        fe_cfg.power_log2 !== shadow[16'h024][12:8])
      fail("FE_CTRL output");
    if (rec_ring.base !== shadow[16'h040] || rec_ring.size !== shadow[16'h044][15:0] ||
        rec_ring.rd !== shadow[16'h048][15:0])
      fail("record ring output");
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (llr_ring[c].base !== shadow[16'h100 + 16 * c] ||
          llr_ring[c].size !== shadow[16'h104 + 16 * c][23:0] ||
          llr_ring[c].rd !== shadow[16'h108 + 16 * c][23:0]) begin
        fail($sformatf("LLR ring %0d output", c));
      end
    end
    for (int u = 0; u < UW_ENTRIES; u++) begin
      if (uw_table[u].symbols !== {shadow[16'h40C + 32 * u], shadow[16'h408 + 32 * u],
                                   shadow[16'h404 + 32 * u], shadow[16'h400 + 32 * u]} ||
          uw_table[u].length !== uw_len_t'(shadow[16'h410 + 32 * u][1:0]) ||
          uw_table[u].threshold !== shadow[16'h410 + 32 * u][31:16]) begin
        fail($sformatf("UW entry %0d output", u));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic do_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    shadow.delete();
    foreach (map[i]) shadow[map[i].address] = map[i].reset;
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    foreach (map[i]) begin
      if (map[i].access == ACC_WO) check(map[i].address, 32'h0, "write-only reads 0");
      else check(map[i].address, map[i].reset, "reset value");
    end
    // inputs shown by the status registers
    check(16'h008, 32'h1, "STATUS after reset");
    check(16'h014, 32'h0);
    check(16'h020, 32'h0);
    for (int k = 0; k < 6; k++) check(16'h050 + 16'(4 * k), 32'h0, "counter reset");
    check(16'h030, 32'h0);
    check_outputs();
  endtask

  task automatic test_read_write();
    repeat (3) begin
      foreach (map[i]) begin
        logic [31:0] data;
        logic [ 3:0] strb;
        data = $urandom;
        strb = ($urandom_range(1) == 0) ? 4'hF : 4'($urandom);
        // keep the controls that act on their own quiet
        if (map[i].address == 16'h004) data[0] = 1'b0;
        wr(map[i].address, data, strb);
        if (map[i].access == ACC_RW) begin
          shadow[map[i].address] = merge(shadow[map[i].address], data, strb) & map[i].mask;
        end
      end
      foreach (map[i]) begin
        if (map[i].access == ACC_WO) check(map[i].address, 32'h0);
        else if (map[i].access == ACC_RO) check(map[i].address, map[i].reset, "read-only");
        else check(map[i].address, shadow[map[i].address]);
      end
      check_outputs();
    end
  endtask

  task automatic test_status_inputs();
    logic [31:0] lo;
    logic [31:0] hi;
    dma_idle = 1'b0;
    bank_in = 1'b1;
    switch_pending = 1'b1;
    check(16'h008, 32'h6);
    bank_in = 1'b0;
    switch_pending = 1'b0;
    // IDLE needs sd_dma idle and the plan not busy
    plan_busy = 1'b1;
    check(16'h008, 32'h0, "IDLE with sd_dma busy and the plan busy");
    dma_idle = 1'b1;
    check(16'h008, 32'h0, "IDLE with the plan busy");
    plan_busy = 1'b0;
    check(16'h008, 32'h1, "IDLE");
    sf_count = 24'hABCDEF;
    check(16'h014, 32'h00AB_CDEF);
    fe_power = 32'h1234_5678;
    check(16'h028, 32'h1234_5678);
    fe_dc.re = 16'h1111;
    fe_dc.im = 16'hEEEE;
    check(16'h02C, 32'hEEEE_1111);
    active_in = 16'hA5F0;
    check(16'h038, 32'h0000_A5F0);
    rec_wr = 16'h4321;
    check(16'h04C, 32'h0000_4321);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      llr_wr[c] = 24'(32'h0012_3400 + c);
      check(16'h10C + 16'(16 * c), 32'h0012_3400 + c);
    end
    // TIME_HI is latched by TIME_LO
    time_in = 48'h0000_7FFF_FFFF_FFF0;
    rd(16'h01C, lo);
    rd(16'h020, hi);
    if ({hi[15:0], lo} < 48'h7FFF_FFFF_FFF0 || {hi[15:0], lo} > 48'h7FFF_FFFF_FFFF + 48'd40 ||
        hi[31:16] != 0) begin
      fail($sformatf("TIME latch %h %h", hi, lo));
    end
    repeat (40) @(negedge clk);
    check(16'h020, hi, "TIME_HI holds until TIME_LO is read");
  endtask

  task automatic test_unmapped();
    logic [15:0] holes[$] = '{
        16'h03C,
        16'h068,
        16'h0FC,
        16'h200,
        16'h3FC,
        16'h500,
        16'h7FC,
        16'hA00,
        16'hBFC,
        16'hC40,
        16'h1000,
        16'h1FFC,
        16'h4000,
        16'hFFFC
    };
    logic [31:0] data;
    foreach (holes[i]) begin
      rd(holes[i], data, 1'b1);
      wr(holes[i], $urandom, 4'hF, 1'b1);
    end
    if (win.req) fail("window request for an unmapped address");
  endtask

  task automatic test_plan_switch();
    int pulses;
    logic [31:0] data;
    pulses = 0;
    fork
      begin
        wr(16'h018, 32'h1);
        wr(16'h018, 32'h0);
        wr(16'h018, 32'h1, 4'hE);
        wr(16'h018, 32'hFFFF_FFFF);
        repeat (3) @(negedge clk);
      end
      begin
        repeat (30) begin
          @(posedge clk);
          #1;
          if (switch_req) pulses++;
        end
      end
    join
    if (pulses != 2) fail($sformatf("PLAN_SWITCH pulses %0d", pulses));

    // no request from a write whose access phase finds a switch pending,
    // whatever the setup phase showed
    for (int k = 0; k < 4; k++) begin
      bit setup_pending;
      bit access_pending;
      setup_pending = k[0];
      access_pending = k[1];
      pulses = 0;
      @(negedge clk);
      fork
        wr(16'h018, 32'h1);
        begin
          switch_pending = setup_pending;
          @(negedge clk);
          switch_pending = access_pending;
          @(negedge clk);
          switch_pending = 1'b0;
        end
        begin
          repeat (4) begin
            @(posedge clk);
            #1;
            if (switch_req) pulses++;
          end
        end
      join
      if (pulses != (access_pending ? 0 : 1)) begin
        fail($sformatf(
             "PLAN_SWITCH pulses %0d with the pending input %0b in setup, %0b in access",
             pulses,
             setup_pending,
             access_pending
             ));
      end
    end

    // SWITCH_PENDING and the window lock from the clock after the request,
    // before sd_btp shows the request
    wr(16'h018, 32'h1);
    check(16'h008, 32'h5, "STATUS in the clock after PLAN_SWITCH");
    check(16'h008, 32'h1, "STATUS two clocks after PLAN_SWITCH, pending input low");
    wr(16'h018, 32'h1);
    wr(16'h2008, 32'h1234_5678, 4'hF, 1'b1);
    if (window_writes != 0 && last_window_addr == 16'h2008) fail("window write in the clock after PLAN_SWITCH");
    wr(16'h018, 32'h1);
    wr(16'h0C04, 32'h1234_5678, 4'h1, 1'b1);
    wr(16'h018, 32'h1);
    rd(16'h2008, data);
  endtask

  // A status bit set by an event in the clock of its clearing write stays
  // set, and a counter cleared in the clock of an event reads 1.
  task automatic test_irq_counters();
    int expected[6];
    logic [31:0] data;
    logic [9:0] event_bits;
    wr(16'h034, 32'h3FF);
    for (int k = 0; k < 6; k++) expected[k] = 0;

    // count random events
    watch_start();
    repeat (300) begin
      logic [5:0] counted;
      @(negedge clk);
      sources = random_sources(late_owed);
      counted = counted_of(sources, late_owed);
      for (int k = 0; k < 6; k++) expected[k] += int'(counted[k]);
    end
    @(negedge clk);
    sources = '0;
    while (late_owed > 0) begin
      expected[4]++;
      @(negedge clk);
    end
    for (int k = 0; k < 6; k++) check(16'h050 + 16'(4 * k), 32'(expected[k]), "counter");
    check(16'h030, 32'h3FF, "all status bits");
    watch = 1'b0;
    if (irq !== 1'b1) fail("IRQ low with enabled status");

    // a status bit is cleared only with the strobe of its byte
    wr(16'h030, 32'h3FF, 4'b0001);
    check(16'h030, 32'h300, "status bits of an unstrobed byte");
    wr(16'h030, 32'h3FF, 4'b1100);
    check(16'h030, 32'h300, "status bits with no data bit strobed");
    wr(16'h030, 32'h3FF, 4'b0010);
    check(16'h030, 32'h0, "status bits cleared byte by byte");

    // clear with an event in the same clock
    for (int b = 0; b < IRQ_W; b++) begin
      fork
        wr(16'h030, 32'h3FF);
        begin
          // the write completes in the clock after its setup
          @(negedge clk);
          set_event_bit(b);
          event_bits = status_of(sources, late_owed);
          if (!event_bits[b]) fail($sformatf("no event %0d in the reference", b));
          @(negedge clk);
          sources = '0;
        end
      join
      check(16'h030, 32'(event_bits), "event in the clearing clock");
      wr(16'h030, 32'(event_bits));
      check(16'h030, 32'h0);
    end
    if (irq !== 1'b0) fail("IRQ with no status");

    // counters cleared with an event in the same clock
    for (int k = 0; k < 6; k++) begin
      fork
        wr(16'h050 + 16'(4 * k), 32'h0, 4'h0);
        begin
          @(negedge clk);
          set_counter_event(k);
          @(negedge clk);
          sources = '0;
        end
      join
      check(16'h050 + 16'(4 * k), 32'h1, "counter cleared with an event");
      wr(16'h050 + 16'(4 * k), $urandom);
      check(16'h050 + 16'(4 * k), 32'h0, "counter cleared");
    end
    wr(16'h030, 32'h3FF);

    // enables gate the interrupt
    wr(16'h034, 32'h004);
    @(negedge clk);
    sources.rec_written = 1'b1;
    sources.detected = 1'b1;
    @(negedge clk);
    sources = '0;
    @(posedge clk);
    #1;
    if (irq) fail("IRQ from a disabled bit");
    @(negedge clk);
    sources.plan_switched = 1'b1;
    @(negedge clk);
    sources = '0;
    @(posedge clk);
    #1;
    if (!irq) fail("no IRQ from an enabled bit");
    wr(16'h030, 32'h3FF);
    @(posedge clk);
    #1;
    if (irq) fail("IRQ after clearing");

    // saturation, from a value placed near the top
    u_dut.count_r[2] = 32'hFFFF_FFFD;
    repeat (5) begin
      @(negedge clk);
      sources.rec_written = 1'b1;
      sources.dropped = 1'b1;
    end
    @(negedge clk);
    sources = '0;
    check(16'h058, 32'hFFFF_FFFF, "counter saturates");
    rd(16'h058, data);
  endtask

  // Sources for one status bit. A record raises REC_WRITTEN together with
  // MISSED, DETECTED or DROPPED.
  task automatic set_event_bit(input int b);
    case (b)
      0: sources.rec_written = 1'b1;
      1: sources.rec_ring_full = 1'b1;
      2: sources.plan_switched = 1'b1;
      3: sources.plan_error = 1'b1;
      4: sources = '{rec_written: 1'b1, dropped: 1'b1, default: '0};
      5: sources.bus_error = 1'b1;
      6: sources.power_ready = 1'b1;
      7: sources.late_corr = 2'b10;
      8: sources.rec_written = 1'b1;
      default: sources = '{rec_written: 1'b1, detected: 1'b1, default: '0};
    endcase
  endtask

  task automatic set_counter_event(input int k);
    case (k)
      0: sources = '{rec_written: 1'b1, detected: 1'b1, default: '0};
      1: sources.rec_written = 1'b1;
      2: sources = '{rec_written: 1'b1, dropped: 1'b1, default: '0};
      3: sources.plan_error = 1'b1;
      4: sources.late_corr = 2'b01;
      default: sources.bus_error = 1'b1;
    endcase
  endtask

  // Late corrections of both lanes in one clock are counted one per clock,
  // and a record with neither detection nor drop counts as missed.
  task automatic test_event_sources();
    logic [NUM_LANES-1:0] late[$] = '{2'b11, 2'b11, 2'b00, 2'b01, 2'b10, 2'b11, 2'b00};
    int late_counts[$] = '{1, 2, 3, 4, 5, 6, 7};
    wr(16'h030, 32'h3FF);
    for (int k = 0; k < 6; k++) wr(16'h050 + 16'(4 * k), 32'h0, 4'h0);
    watch_start();

    foreach (late[i]) begin
      @(negedge clk);
      sources.late_corr = late[i];
      @(posedge clk);
      #1;
      if (u_dut.count_r[4] !== 32'(late_counts[i])) begin
        fail($sformatf("CNT_LATE_CORR %0d after clock %0d", u_dut.count_r[4], i));
      end
    end
    @(negedge clk);
    sources = '0;
    repeat (2) begin
      @(posedge clk);
      #1;
    end
    check(16'h060, 32'd8, "late corrections of both lanes");
    check(16'h030, 32'h080, "LATE_CORRECTION alone");

    // records: written alone, detected, dropped, alone again
    @(negedge clk);
    sources.rec_written = 1'b1;
    @(negedge clk);
    sources.detected = 1'b1;
    @(negedge clk);
    sources.detected = 1'b0;
    sources.dropped  = 1'b1;
    @(negedge clk);
    sources.dropped = 1'b0;
    @(negedge clk);
    sources = '0;
    check(16'h050, 32'd1, "detected records");
    check(16'h054, 32'd2, "missed records");
    check(16'h058, 32'd1, "dropped records");
    check(16'h030, 32'h391, "status after records");
    watch = 1'b0;
    wr(16'h030, 32'h3FF);
  endtask

  // Window accesses with wait states, refusal while locked, partial writes.
  task automatic test_window();
    logic [15:0] addresses[$] = '{
        16'h800,
        16'h81C,
        16'h9E4,
        16'hC00,
        16'hC3C,
        16'h2000,
        16'h2004,
        16'h3FF8,
        16'h3FFC
    };
    int seen_wait;
    seen_wait = 0;
    foreach (addresses[i]) begin
      logic [31:0] data;
      data = $urandom;
      wr(addresses[i], data);
      seen_wait = (wait_states > seen_wait) ? wait_states : seen_wait;
      if (last_window_addr != addresses[i] || last_window_wdata != data) fail("window write");
      check(addresses[i], data, "window read");
    end
    if (seen_wait < 2) fail("no wait states seen");

    // partial plan write: read, merge, write
    window_mem[16'h2010] = 32'h1122_3344;
    wr(16'h2010, 32'hAABB_CCDD, 4'b0101);
    check(16'h2010, 32'h11BB_33DD, "merged plan write");

    // partial writes elsewhere are dropped without error
    window_mem[16'h0C08] = 32'h0000_1234;
    wr(16'h0C08, 32'hFFFF_FFFF, 4'b0011);
    check(16'h0C08, 32'h0000_1234, "partial segment write dropped");

    // refused while a switch is pending
    window_lock = 1'b1;
    switch_pending = 1'b1;
    wr(16'h2018, 32'h5555_5555, 4'hF, 1'b1);
    wr(16'h2018, 32'h5555_5555, 4'h3, 1'b1);
    wr(16'h0804, 32'h5555_5555, 4'hF, 1'b1);
    wr(16'h0804, 32'h5555_5555, 4'h1, 1'b1);
    check(16'h0804, window_mem.exists(16'h0804) ? window_mem[16'h0804] : 32'h0,
          "read while locked");
    window_lock = 1'b0;
    switch_pending = 1'b0;

    // a refusal by the window itself is passed on
    window_lock = 1'b1;
    wr(16'h2018, 32'h5555_5555, 4'hF, 1'b1);
    wr(16'h2018, 32'h5555_5555, 4'h3, 1'b1);
    window_lock = 1'b0;

    // slowest responder: ack after 8 clocks
    max_wait = 8;
    repeat (10) wr(16'h2020, $urandom);
    max_wait = 6;
  endtask

  // RUNNING follows the first superframe after RUN.
  task automatic test_running();
    wr(16'h004, 32'h1);
    check(16'h008, 32'h1, "not running before the first superframe");
    repeat (5) @(negedge clk);
    check(16'h008, 32'h1, "not running while the count shows none");
    sf_count = 24'h0;
    repeat (3) @(negedge clk);
    check(16'h008, 32'h9, "running");
    sf_count = 24'hFFFFFF;
    repeat (3) @(negedge clk);
    check(16'h008, 32'h9, "running through the count wrap");
    wr(16'h004, 32'h0);
    repeat (3) @(negedge clk);
    check(16'h008, 32'h1, "stopped");
    sf_count = 24'h0;
    shadow[16'h004] = 32'h0;
  endtask

  // An access right after reset, and resets in the middle of accesses.
  task automatic test_resets();
    logic [31:0] data;
    logic err;
    // setup phase in the first clock after reset
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    shadow.delete();
    foreach (map[i]) shadow[map[i].address] = map[i].reset;
    apb(1'b0, 16'h000, 32'h0, 4'h0, data, err);
    if (data !== 32'h5344_0100 || err) fail("access in the first clock after reset");

    // reset during a window access with a slow responder
    max_wait = 8;
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = 16'h2100;
    pwdata = 32'hDEAD_BEEF;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    #1;
    if (win.req || pready) fail("window request or PREADY in reset");
    @(negedge clk);
    rst_n = 1'b1;
    max_wait = 6;
    check(16'h004, 32'h0, "CTRL after reset in mid-access");
    wr(16'h2100, 32'h0000_0042);
    check(16'h2100, 32'h0000_0042, "window after reset in mid-access");

    // reset while a register write waits in its access phase
    wr(16'h00C, 32'h0002_0000);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 16'h00C;
    pwdata = 32'h0003_0000;
    pstrb  = 4'hF;
    rst_n  = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    check(16'h00C, 32'h0001_0000, "SF_LEN back at its reset value");
    // an access phase whose setup fell into reset still completes
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h000;
    rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b1;
    repeat (3) begin
      @(negedge clk);
      if (pready) break;
    end
    if (!pready || prdata !== 32'h5344_0100) fail("access phase across the end of reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    build_map();
    do_reset();
    test_reset_values();
    test_read_write();
    test_status_inputs();
    test_unmapped();
    test_plan_switch();
    test_irq_counters();
    test_event_sources();
    test_window();
    test_running();
    test_resets();
    repeat (5) @(negedge clk);
    if (errors == 0) $display("TEST PASSED regs");
    else $display("TEST FAILED regs with %0d errors", errors);
    $finish;
  end

endmodule
