module tb;
  import sd_pkg::*;

  `include "btp_model.svh"

  localparam longint WATCHDOG = 3_000_000;
  localparam longint WRAP = 64'd1 << TIME_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic run = 1'b0;
  logic sf_ext = 1'b0;
  logic [31:0] sf_len = 32'd40000;
  logic [31:0] sf_delay = 32'd16384;
  logic sf_strobe = 1'b0;
  logic switch_req = 1'b0;
  win_req_t win = '0;
  win_rsp_t win_rsp;
  uw_entry_t [UW_ENTRIES-1:0] uw_table;
  det_note_t [NUM_LANES-1:0] note = '0;
  burst_end_t [NUM_LANES-1:0] burst_end = '0;
  logic [NUM_CARRIERS-1:0] seq_busy = '0;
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

  sd_btp u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_run           (run),
      .i_sf_ext        (sf_ext),
      .i_sf_len        (sf_len),
      .i_sf_delay      (sf_delay),
      .i_sf_strobe     (sf_strobe),
      .i_switch_req    (switch_req),
      .i_win           (win),
      .o_win           (win_rsp),
      .i_uw_table      (uw_table),
      .i_note          (note),
      .i_end           (burst_end),
      .i_seq_busy      (seq_busy),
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

  // ---------------------------------------------------------------------------
  // CHECK BOOKKEEPING
  // ---------------------------------------------------------------------------
  btp_model model;
  int errors = 0;
  longint cycles = 0;
  longint tb_time = 0;
  int dut_plan_errors = 0;
  int dut_tickets = 0;
  int dut_drops[8];
  longint active_cycles[NUM_CARRIERS];
  longint window_cycles = 0;
  bit checking = 1'b0;
  string test_name;
  longint time_start = 0;
  bit time_preset;
  int tickets_after_wrap = 0;
  int detect_pct = 80;
  int force_miss_seq[NUM_CARRIERS];  // -1: none
  int early_detect_seq[NUM_CARRIERS];
  int late_miss_seq[NUM_CARRIERS];  // miss reported after the burst's need has passed
  int switch_tickets_old = 0;
  int late_seen[NUM_CARRIERS][$];  // opening delays presented, per carrier
  int switch_tickets_new = 0;
  bit follow_dut = 1'b0;  // presentation clocks from the unit, fates from the model
  longint delay_max = 0;  // largest presentation delay after the opening instant
  int late_drops = 0;  // entries dropped for a delay of 63 clocks or more
  int follow_tickets[NUM_CARRIERS];
  longint watchdog = WATCHDOG;

  function void fail(string msg);
    errors++;
    $display("ERROR t=%0d %s", tb_time, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // LANE MODEL: DETECTIONS, MISSES AND BURST ENDS
  // ---------------------------------------------------------------------------
  typedef struct {
    longint at;
    int carrier;
    int unsigned seq;
    bit detected;
  } lane_event_t;

  lane_event_t note_queue[NUM_LANES][$];
  lane_event_t end_queue[NUM_LANES][$];
  longint last_note[NUM_CARRIERS];

  function automatic void insert_sorted(ref lane_event_t q[$], input lane_event_t ev);
    int i;
    for (i = 0; i < q.size(); i++) begin
      if (q[i].at > ev.at) break;
    end
    q.insert(i, ev);
  endfunction

  function void schedule_lane(longint t, open_req_t o);
    real period;
    int aperture;
    int uw_len;
    int length;
    lane_event_t ev;
    bit detect;
    longint at;
    period   = real'(o.desc.cfg.sym_period) / 65536.0;
    aperture = int'(o.desc.aperture);
    uw_len   = int'(uw_symbols(o.desc.uw_length));
    length   = int'(o.desc.length_m1) + 1;
    detect   = ($urandom_range(99) < detect_pct);
    if (force_miss_seq[o.desc.carrier] == int'(o.desc.seq)) detect = 0;
    if (early_detect_seq[o.desc.carrier] == int'(o.desc.seq)) detect = 1;
    if (detect) begin
      int offset;
      offset = (early_detect_seq[o.desc.carrier] == int'(o.desc.seq)) ? 0 :
          $urandom_range(2 * aperture + 2);
      at = t + longint'((FILL_SYMBOLS + uw_len - 1 + offset) * period) + $urandom_range(40);
    end else begin
      at = t + longint'((FILL_SYMBOLS + 2 * aperture + uw_len + 2) * period) + 20;
    end
    if (late_miss_seq[o.desc.carrier] == int'(o.desc.seq)) begin
      detect = 0;
      at = t + longint'((2 * FILL_SYMBOLS + 2 * aperture + 2 + length) * period) + 40;
    end
    if (at <= last_note[o.desc.carrier]) at = last_note[o.desc.carrier] + 1;
    last_note[o.desc.carrier] = at;
    ev = '{at: at, carrier: o.desc.carrier, seq: o.desc.seq, detected: detect};
    insert_sorted(note_queue[lane_of(o.desc.carrier)], ev);
    if (detect) begin
      ev.at = at + longint'((length - uw_len) * period) + 30 + $urandom_range(60);
      insert_sorted(end_queue[lane_of(o.desc.carrier)], ev);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // PER-CLOCK MODEL AND COMPARISON
  // ---------------------------------------------------------------------------
  // Under a pile of due entries the unit presents them as its conversions
  // finish, which the model does not time. The unit's ticket then picks the
  // carrier and clock, and the model gives everything else.
  function automatic void follow_ticket(output ticket_t exp_ticket,
                                        output open_req_t exp_open[NUM_LANES], output int issued);
    int c;
    longint delay;
    exp_ticket = '0;
    issued = -1;
    for (int l = 0; l < NUM_LANES; l++) exp_open[l] = '0;
    if (!run) return;
    for (int k = 0; k < NUM_CARRIERS; k++) model.settle_head(k);
    if (ticket.valid !== 1'b1) return;
    c = int'(ticket.carrier);
    if (model.queue[c].size() == 0 || model.queue[c][0].t_open > tb_time) begin
      fail($sformatf("carrier %0d ticket before its entry is due", c));
      return;
    end
    delay = tb_time - model.queue[c][0].t_open;
    if (delay > delay_max) delay_max = delay;
    model.ticket_of(c, tb_time, seq_busy, exp_ticket, exp_open);
    if (exp_ticket.reason == REASON_PLAN_CONFLICT && delay >= longint'(2 ** OPEN_LATE_W - 1))
      late_drops++;
    follow_tickets[c]++;
    issued = c;
  endfunction

  always @(negedge clk) begin
    bit [NUM_CARRIERS-1:0] note_valid;
    bit [NUM_CARRIERS-1:0] note_detected;
    bit [NUM_CARRIERS-1:0] end_valid;
    ticket_t exp_ticket;
    open_req_t exp_open[NUM_LANES];
    int issued;

    if (!rst_n) begin
      note <= '0;
      burst_end <= '0;
    end else begin
      // lane events of this clock
      note_valid = '0;
      note_detected = '0;
      end_valid = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        det_note_t  n;
        burst_end_t e;
        n = '0;
        e = '0;
        if (note_queue[l].size() > 0 && note_queue[l][0].at <= tb_time) begin
          lane_event_t ev;
          ev = note_queue[l].pop_front();
          n.valid = 1'b1;
          n.carrier = carrier_t'(ev.carrier);
          n.seq = seq_t'(ev.seq);
          n.detected = ev.detected;
          note_valid[ev.carrier] = 1'b1;
          note_detected[ev.carrier] = ev.detected;
        end
        if (end_queue[l].size() > 0 && end_queue[l][0].at <= tb_time) begin
          lane_event_t ev;
          ev = end_queue[l].pop_front();
          e.valid = 1'b1;
          e.carrier = carrier_t'(ev.carrier);
          end_valid[ev.carrier] = 1'b1;
        end
        note[l] = n;
        burst_end[l] = e;
      end
      #1;

      // frame
      model.step_frame(tb_time, run, sf_ext, longint'(sf_len), longint'(sf_delay), sf_strobe,
                       switch_req);
      if (now != time_t'(tb_time)) fail($sformatf("time %0d", now));

      // tickets and openings
      if (follow_dut) begin
        follow_ticket(exp_ticket, exp_open, issued);
      end else begin
        model.expect_ticket(tb_time, run, seq_busy, exp_ticket, exp_open, issued);
      end
      if (ticket.valid !== exp_ticket.valid || (exp_ticket.valid && ticket !== exp_ticket)) begin
        fail($sformatf("ticket %p expected %p", ticket, exp_ticket));
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (open_req[l].valid !== exp_open[l].valid ||
            (exp_open[l].valid && open_req[l] !== exp_open[l])) begin
          fail($sformatf("open[%0d] %p expected %p", l, open_req[l], exp_open[l]));
        end
        if (exp_open[l].valid) schedule_lane(tb_time, exp_open[l]);
        if (open_req[l].valid === 1'b1)
          late_seen[open_req[l].desc.carrier].push_back(open_req[l].late);
      end
      if (ticket.valid) begin
        dut_tickets++;
        if (tb_time >= WRAP) tickets_after_wrap++;
        if (ticket.dropped) dut_drops[ticket.reason]++;
        if (ticket.bank) switch_tickets_new++;
        else switch_tickets_old++;
      end
      if (plan_error) dut_plan_errors++;

      model.step_carriers(tb_time, issued, issued >= 0 && !exp_ticket.dropped, note_valid,
                          note_detected, end_valid);
      model.prune(tb_time);

      // registered outputs of the next clock are compared there, so the
      // state checks below use the model after this clock's updates
      window_cycles++;
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (active[c]) active_cycles[c]++;
      end
      cycles++;
      if (cycles > watchdog) $fatal(1, "watchdog: %0d cycles", cycles);
      tb_time++;
    end
  end

  // State outputs reflect the model's registers of the same clock.
  bit [NUM_CARRIERS-1:0] model_feed_r;
  bit [NUM_CARRIERS-1:0] model_active_r;
  int unsigned model_sf_r;
  bit model_bank_r;
  bit model_pending_r;
  bit model_switched_r;

  always @(posedge clk) begin
    #2;
    if (rst_n && checking) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (feed[c] !== model.feed_at(c, tb_time)) begin
          fail($sformatf("feed[%0d] %b", c, feed[c]));
        end
        if (active[c] !== model.active[c]) fail($sformatf("active[%0d] %b", c, active[c]));
      end
      if (busy !== (|active)) fail("busy");
      if (sf_count !== SF_W'(model.cur_sf))
        fail($sformatf("sf_count %0d exp %0d", sf_count, model.cur_sf));
      if (bank !== model.cur_bank) fail("bank");
      if (switch_pending !== model.pending) fail("switch_pending");
      if (plan_switched !== model.switched) fail("plan_switched");
    end
  end

  // ---------------------------------------------------------------------------
  // SWITCH REQUESTS AT GIVEN CLOCKS
  // ---------------------------------------------------------------------------
  bit drive_requests = 1'b0;
  longint request_clocks[$];  // ascending
  longint switch_log[$];  // clocks with o_plan_switched high

  always @(negedge clk) begin
    if (drive_requests) begin
      switch_req = 1'b0;
      while (request_clocks.size() > 0 && request_clocks[0] <= tb_time) begin
        if (request_clocks[0] < tb_time)
          fail($sformatf("request clock %0d missed", request_clocks[0]));
        else switch_req = 1'b1;
        void'(request_clocks.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    #2;
    if (rst_n && plan_switched === 1'b1) switch_log.push_back(tb_time);
  end

  // ---------------------------------------------------------------------------
  // WINDOW DRIVER
  // ---------------------------------------------------------------------------
  // Scenario code queues accesses; one process performs them in order.
  typedef struct {
    bit write;
    logic [15:0] address;
    logic [31:0] data;
    bit check;  // reads: compare with data; writes: expect an error
    bit expect_err;
  } win_op_t;

  win_op_t win_ops[$];
  bit win_idle = 1'b1;

  initial begin
    forever begin
      win_op_t op;
      int wait_clocks;
      bit locked;
      @(negedge clk);
      if (win_ops.size() == 0 || !rst_n) begin
        win_idle = win_ops.size() == 0;
        continue;
      end
      win_idle = 1'b0;
      op = win_ops.pop_front();
      win.req = 1'b1;
      win.write = op.write;
      win.addr = op.address[15:2];
      win.wdata = op.data;
      locked = switch_pending;
      wait_clocks = 0;
      do begin
        @(posedge clk);
        #1;
        wait_clocks++;
        if (wait_clocks > 8) fail("window ack later than 8 clocks");
      end while (!win_rsp.ack && rst_n);
      if (op.write) begin
        if (win_rsp.err != locked) begin
          fail($sformatf("window write to %h err %b with lock %b", op.address, win_rsp.err, locked
               ));
        end
        if (op.check && !win_rsp.err) fail($sformatf("write to %h not refused", op.address));
        if (!win_rsp.err) mirror(op.address, op.data);
      end else if (op.check && (win_rsp.err || win_rsp.rdata !== op.data)) begin
        fail($sformatf(
             "window read %h = %h err %b, expected %h",
             op.address,
             win_rsp.rdata,
             win_rsp.err,
             op.data
             ));
      end
      @(negedge clk);
      win = '0;
    end
  end

  function void win_write(input logic [15:0] address, input logic [31:0] data);
    win_ops.push_back('{write: 1'b1, address: address, data: data, check: 1'b0,
                      expect_err: 1'b0});
  endfunction

  function void win_write_refused(input logic [15:0] address, input logic [31:0] data);
    win_ops.push_back('{write: 1'b1, address: address, data: data, check: 1'b1,
                      expect_err: 1'b1});
  endfunction

  function void win_expect(input logic [15:0] address, input logic [31:0] data);
    win_ops.push_back('{write: 1'b0, address: address, data: data, check: 1'b1,
                      expect_err: 1'b0});
  endfunction

  task automatic win_wait();
    do @(negedge clk); while (win_ops.size() != 0 || !win_idle);
  endtask

  function void mirror(logic [15:0] address, logic [31:0] data);
    bit shadow;
    int c;
    shadow = !model.cur_bank;
    if (address >= 16'h2000 && address < 16'h4000) begin
      int e;
      e = (address - 16'h2000) >> 3;
      if (address[2]) model.plan[shadow][e][63:32] = {18'd0, data[13:0]};
      else model.plan[shadow][e][31:0] = data;
    end else if (address >= 16'h0C00 && address < 16'h0C40) begin
      c = (address - 16'h0C00) >> 2;
      model.seg[shadow][c] = data[20:0];
    end else if (address >= 16'h0800 && address < 16'h0A00) begin
      c = (address - 16'h0800) >> 5;
      case (address[4:2])
        3'd0: begin
          model.cfg[shadow][c].enable = data[0];
          model.cfg[shadow][c].rolloff = rolloff_t'(data[2:1]);
          model.cfg[shadow][c].win_track = data[3];
          model.cfg[shadow][c].llr6 = data[4];
        end
        3'd1: model.cfg[shadow][c].nco_freq = data;
        3'd2: model.cfg[shadow][c].sym_period = data;
        3'd3: model.cfg[shadow][c].sym_inc = data[23:0];
        3'd4: begin
          model.cfg[shadow][c].tim_kp_shift = data[3:0];
          model.cfg[shadow][c].tim_ki_shift = data[7:4];
          model.cfg[shadow][c].car_kp_shift = data[11:8];
          model.cfg[shadow][c].car_ki_shift = data[15:12];
        end
        3'd5: model.cfg[shadow][c].win_tan = data[15:0];
        default: ;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // PLAN WRITING
  // ---------------------------------------------------------------------------
  typedef struct {
    int carrier;
    int start;
    int length;
    int modulation;
    int uw;
    int aperture;
  } plan_line_t;

  function automatic void write_cfg(input int c, input bit enable, input int period_fx,
                                    input int nco, input int gains);
    int d;
    d = (period_fx < (40 << 16)) ? 0 : (period_fx < (80 << 16)) ? 1 :
        (period_fx < (160 << 16)) ? 2 : (period_fx < (320 << 16)) ? 3 : 4;
    win_write(16'h0800 + 16'(32 * c) + 16'h0, {27'd0, 1'b1, 1'b0, 2'(c % 3), enable});
    win_write(16'h0800 + 16'(32 * c) + 16'h4, nco);
    win_write(16'h0800 + 16'(32 * c) + 16'h8, period_fx);
    win_write(16'h0800 + 16'(32 * c) + 16'hC,
              32'(longint'(16) * (longint'(1) << d) * (longint'(1) << 40) / longint'(period_fx)));
    win_write(16'h0800 + 16'(32 * c) + 16'h10, gains);
    win_write(16'h0800 + 16'(32 * c) + 16'h14, 32'h0000_1234 + c);
  endfunction

  function automatic void write_entry(input int e, input plan_line_t line);
    logic [63:0] raw;
    raw = '0;
    raw[3:0] = 4'(line.carrier);
    raw[23:4] = 20'(line.start);
    raw[35:24] = 12'(line.length - 1);
    raw[37:36] = 2'(line.modulation);
    raw[40:38] = 3'(line.uw);
    raw[45:41] = 5'(line.aperture);
    win_write(16'h2000 + 16'(8 * e), raw[31:0]);
    win_write(16'h2004 + 16'(8 * e), raw[63:32]);
  endfunction

  function automatic void write_segment(input int c, input int first, input int count);
    win_write(16'h0C00 + 16'(4 * c), {11'd0, 11'(count), 10'(first)});
  endfunction

  // Writes the lines carrier by carrier from entry `base` and sets the segments.
  function automatic void write_plan(input plan_line_t lines[$], input int base);
    int e;
    e = base;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      int first;
      int count;
      first = e;
      count = 0;
      foreach (lines[i]) begin
        if (lines[i].carrier == c || (lines[i].carrier >= 16 && lines[i].carrier - 16 == c)) begin
          plan_line_t l;
          l = lines[i];
          if (l.carrier >= 16) l.carrier = (c + 1) % 16;  // wrong carrier field
          write_entry(e % PLAN_DEPTH, l);
          e++;
          count++;
        end
      end
      write_segment(c, first % PLAN_DEPTH, count);
    end
  endfunction

  // Random plan of one carrier within a superframe of sf_clocks clocks.
  function automatic void random_lines(ref plan_line_t lines[$], input int c, input int period_fx,
                                       input longint sf_clocks, input bit errors, input bit beyond);
    int symbols;
    int s;
    symbols = int'((sf_clocks << 16) / period_fx);
    s = $urandom_range(40);
    while (1) begin
      plan_line_t l;
      int max_len;
      max_len = symbols - 40 - s;
      if (max_len < 64) break;
      l.carrier = c;
      l.start = s;
      l.length = $urandom_range(64, (max_len < 600) ? max_len : 600);
      l.modulation = $urandom_range(2);
      l.uw = $urandom_range(6);
      l.aperture = $urandom_range(16);
      if (errors && $urandom_range(19) == 0) begin
        case ($urandom_range(
            3
        ))
          0: l.modulation = 3;
          1: l.aperture = 17 + $urandom_range(14);
          2: l.uw = 7;
          default: l.carrier = 16 + c;
        endcase
      end
      lines.push_back(l);
      s += l.length + (($urandom_range(3) == 0) ? 0 : $urandom_range(80));
    end
    if (beyond && $urandom_range(3) == 0) begin
      plan_line_t l;
      l = '{
          carrier: c,
          start: symbols + 1 + $urandom_range(50),
          length: 64,
          modulation: 1,
          uw: 0,
          aperture: 0
      };
      lines.push_back(l);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCE HELPERS
  // ---------------------------------------------------------------------------
  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic pulse_switch();
    win_wait();
    @(negedge clk);
    switch_req = 1'b1;
    @(negedge clk);
    switch_req = 1'b0;
  endtask

  // Holds the reset for the given number of clocks.
  task automatic do_reset(input int length = 5);
    rst_n = 1'b0;
    run = 1'b0;
    checking = 1'b0;
    clocks(length - 1);
    model.reset();
    for (int l = 0; l < NUM_LANES; l++) begin
      note_queue[l].delete();
      end_queue[l].delete();
    end
    for (int c = 0; c < NUM_CARRIERS; c++) last_note[c] = 0;
    tb_time = 0;
    dut_plan_errors = 0;
    model.plan_errors = 0;
    @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
  endtask

  // Moves the time base to the instant given by +time_start just before the
  // first rise of RUN, so that a run can cross the wrap at 2^48. The model
  // keeps counting past it.
  task automatic preset_time(input longint start);
    @(posedge clk);
    #1;
    u_dut.u_frame.time_r  = time_t'(start);
    u_dut.u_frame.ahead_r = time_t'(start + 2);
    tb_time = start;
    clocks(2);
  endtask

  task automatic start_run();
    if (time_preset) begin
      preset_time(time_start);
      time_preset = 1'b0;
    end
    run = 1'b1;
  endtask

  // Waits until every opened burst has had its note and end.
  task automatic drain();
    int guard;
    guard = 0;
    while (guard < 400000) begin
      bit pending_events;
      pending_events = 0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (note_queue[l].size() > 0 || end_queue[l].size() > 0) pending_events = 1;
      end
      if (!pending_events && !busy && !plan_error) break;
      @(negedge clk);
      guard++;
    end
  endtask

  function automatic int period_of(input real symbols_clocks);
    return int'(symbols_clocks * 65536.0);
  endfunction

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  int period_fx[NUM_CARRIERS];

  function automatic void random_setup(input longint sf_clocks, input bit errors, input int base,
                                       input bit beyond = 1'b1);
    plan_line_t lines[$];
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      period_fx[c] = period_of(20.0 + $urandom_range(300) + $urandom_range(65535) / 65536.0);
      if (c % 5 == 4) period_fx[c] = period_of(20.0);
      write_cfg(c, c != 3, period_fx[c], $urandom, $urandom_range(16'hFFFF));
      if (c != UNUSED_CARRIER && !(beyond == 1'b0 && c == 2)) begin
        random_lines(lines, c, period_fx[c], sf_clocks, errors, errors && beyond);
      end
    end
    // beyond the next strobe's superframe start, found only after prefetch
    if (!beyond) begin
      write_cfg(2, 1, period_of(100.0), 0, 16'h1234);
      lines.push_back('{carrier: 2, start: 360, length: 64, modulation: 1, uw: 0, aperture: 0
                      });
    end
    // carrier 8 has entries that must be refused
    if (errors) begin
      lines.push_back('{carrier: 8, start: 10, length: 64, modulation: 1, uw: 0, aperture: 0
                      });
      lines.push_back('{carrier: 8, start: 200, length: 64, modulation: 1, uw: 0, aperture: 0
                      });
    end
    write_plan(lines, base);
  endfunction

  task automatic run_superframes(input int n);
    int unsigned first;
    win_wait();
    win_wait();
    start_run();
    clocks(2);
    while (sf_count == '1) @(negedge clk);
    first = sf_count;
    while (sf_count != SF_W'(first + n)) @(negedge clk);
  endtask

  task automatic scenario_plan();
    random_setup(40000, 1'b1, 0);
    pulse_switch();
    clocks(4);
    sf_len = 40000;
    run_superframes(4);
    @(negedge clk);
    run = 1'b0;
    drain();
  endtask

  task automatic scenario_queue();
    random_setup(40000, 1'b0, 100);
    pulse_switch();
    clocks(4);
    sf_len = 40000;
    fork
      begin
        run_superframes(4);
      end
      begin
        repeat (180000) begin
          @(negedge clk);
          if ($urandom_range(99) < 3) seq_busy = $urandom & $urandom;
        end
      end
    join
    seq_busy = '0;
    @(negedge clk);
    run = 1'b0;
    drain();
    if (dut_drops[REASON_QUEUE_FULL] == 0) fail("no queue-full drop seen");
  endtask

  // S = 0 opening in the previous superframe, an entry ending just before the
  // boundary, one starting exactly at it, and back-to-back bursts.
  task automatic scenario_sf_edge();
    plan_line_t lines[$];
    int edge_start;
    sf_len = 32000;
    write_cfg(0, 1, period_of(320.0), 0, 16'h1234);
    write_cfg(1, 1, period_of(100.0), 0, 16'h1234);
    write_cfg(2, 1, period_of(100.0), 0, 16'h1234);
    write_cfg(4, 1, period_of(20.0), 0, 16'h1234);
    lines.push_back('{carrier: 0, start: 0, length: 64, modulation: 1, uw: 0, aperture: 16});
    // t_S one clock before the next start, and t_S exactly at it
    lines.push_back('{carrier: 1, start: 319, length: 64, modulation: 1, uw: 0, aperture: 16
                    });
    lines.push_back('{carrier: 2, start: 320, length: 64, modulation: 1, uw: 0, aperture: 16
                    });
    // back to back, no guard
    edge_start = 100;
    for (int i = 0; i < 6; i++) begin
      lines.push_back('{carrier: 4, start: edge_start, length: 96, modulation: 1, uw: 2,
                      aperture: (i % 2) ? 0 : 16});
      edge_start += 96;
    end
    write_plan(lines, 10);
    pulse_switch();
    clocks(4);
    run_superframes(3);
    @(negedge clk);
    run = 1'b0;
    drain();
    if (model.plan_errors < 3) fail("entry at the superframe boundary was not refused");
  endtask

  // Review case R1 at 3.2 Msym/s: k at S = 1000 (length 96, A = 16), k+1 at
  // 1096; k is missed early, and a later burst is detected at once.
  task automatic scenario_feed();
    plan_line_t lines[$];
    sf_len = 40000;
    write_cfg(5, 1, period_of(20.0), 0, 16'h1234);
    write_cfg(6, 1, period_of(20.0), 0, 16'h1234);
    lines.push_back('{carrier: 5, start: 1000, length: 96, modulation: 1, uw: 2, aperture: 16
                    });
    lines.push_back('{carrier: 5, start: 1096, length: 96, modulation: 1, uw: 2, aperture: 16
                    });
    lines.push_back('{carrier: 5, start: 1300, length: 256, modulation: 1, uw: 2, aperture: 8
                    });
    lines.push_back('{carrier: 6, start: 100, length: 64, modulation: 1, uw: 0, aperture: 16
                    });
    lines.push_back('{carrier: 6, start: 500, length: 1000, modulation: 2, uw: 1, aperture: 4
                    });
    write_plan(lines, 40);
    force_miss_seq[5] = 0;
    early_detect_seq[5] = 2;
    early_detect_seq[6] = 1;
    late_miss_seq[6] = 2;
    detect_pct = 100;
    pulse_switch();
    clocks(4);
    run_superframes(2);
    @(negedge clk);
    run = 1'b0;
    drain();
  endtask

  // Switch in the middle of a burst, a request after the decision, and the
  // write lock.
  task automatic scenario_switch();
    plan_line_t lines[$];
    sf_len = 30000;
    write_cfg(9, 1, period_of(50.0), 32'h0100_0000, 16'h1234);
    lines.push_back('{carrier: 9, start: 450, length: 300, modulation: 1, uw: 2, aperture: 8
                    });
    write_plan(lines, 0);
    pulse_switch();
    clocks(4);
    // bank B holds another plan for carrier 9
    lines.delete();
    write_cfg(9, 1, period_of(50.0), 32'h0100_0000, 16'h1234);
    lines.push_back('{carrier: 9, start: 20, length: 200, modulation: 2, uw: 1, aperture: 4});
    write_plan(lines, 500);
    win_wait();
    run = 1'b1;
    // request in superframe 0, before the decision of superframe 1
    while (sf_count != 0) @(negedge clk);
    clocks(1000);
    pulse_switch();
    // the shadow is locked until the switch
    win_write_refused(16'h0C00 + 16'(4 * 9), 32'h0);
    win_write_refused(16'h2000 + 16'(8 * 500), 32'h0);
    win_write_refused(16'h0800 + 16'(32 * 9) + 16'h8, 32'h0);
    win_expect(16'h0C00 + 16'(4 * 9), {11'd0, 11'd1, 10'd500});
    win_expect(16'h2000 + 16'(8 * 500), {8'(199), 20'(20), 4'(9)});
    win_wait();
    while (sf_count != 1) @(negedge clk);
    // the next request comes after the decision of superframe 2
    while (now < model.gap_next - 100) @(negedge clk);
    clocks(200);
    pulse_switch();
    while (sf_count != 3) @(negedge clk);
    clocks(100);
    // the lock has gone with the switch
    win_write(16'h0800 + 16'(32 * 9) + 16'h14, 32'h0000_4321);
    win_expect(16'h0800 + 16'(32 * 9) + 16'h14, 32'h0000_4321);
    win_wait();
    while (sf_count != 4) @(negedge clk);
    @(negedge clk);
    run = 1'b0;
    drain();
    if (switch_tickets_old == 0 || switch_tickets_new == 0) fail("switch did not change banks");
  endtask

  // A rate change takes effect with the plan that carries it, and an entry
  // with other chain settings while the carrier is still busy is a conflict.
  task automatic scenario_rate_switch();
    plan_line_t lines[$];
    sf_len = 20000;
    write_cfg(10, 1, period_of(40.0), 32'h0200_0000, 16'h1234);
    lines.push_back('{carrier: 10, start: 300, length: 400, modulation: 1, uw: 0, aperture: 16
                    });
    write_plan(lines, 0);
    pulse_switch();
    clocks(4);
    lines.delete();
    write_cfg(10, 1, period_of(25.0), 32'h0300_0000, 16'h1234);
    // starts at the old burst's end, so it opens while that burst still runs
    lines.push_back('{carrier: 10, start: 320, length: 64, modulation: 1, uw: 0, aperture: 16
                    });
    lines.push_back('{carrier: 10, start: 600, length: 128, modulation: 1, uw: 0, aperture: 16
                    });
    write_plan(lines, 700);
    detect_pct = 100;
    win_wait();
    run = 1'b1;
    while (sf_count != 0) @(negedge clk);
    clocks(100);
    pulse_switch();
    while (sf_count != 3) @(negedge clk);
    @(negedge clk);
    run = 1'b0;
    drain();
    if (dut_drops[REASON_PLAN_CONFLICT] == 0) fail("no conflict at the rate change");
  endtask

  // External strobes: normal ones, an early one (plan error), and entries
  // whose superframe end is only known after prefetch.
  task automatic scenario_ext();
    longint next_strobe;
    random_setup(30000, 1'b1, 300, 1'b0);
    pulse_switch();
    clocks(4);
    sf_ext   = 1'b1;
    sf_delay = 20000;
    win_wait();
    win_wait();
    start_run();
    next_strobe = tb_time + 100;
    for (int k = 0; k < 5; k++) begin
      while (tb_time < next_strobe) @(negedge clk);
      sf_strobe = 1'b1;
      @(negedge clk);
      sf_strobe = 1'b0;
      if (k == 2) begin
        // announces nothing, its superframe has not started
        clocks(500);
        sf_strobe = 1'b1;
        @(negedge clk);
        sf_strobe = 1'b0;
      end
      next_strobe += 30000 + $urandom_range(3000);
    end
    while (sf_count != 4) @(negedge clk);
    clocks(25000);
    @(negedge clk);
    run = 1'b0;
    drain();
  endtask

  // Reset in the middle of a run, then a fresh run.
  task automatic scenario_reset();
    int reset_clocks;
    random_setup(30000, 1'b0, 0);
    pulse_switch();
    clocks(4);
    sf_len = 30000;
    win_wait();
    run = 1'b1;
    while (sf_count != 1) @(negedge clk);
    clocks(7000);
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 5;
    do_reset(reset_clocks);
    // everything is back at its reset value, including the settings
    win_expect(16'h0C00, 32'h0);
    win_expect(16'h0800 + 16'h8, 32'h0);
    win_wait();
    random_setup(30000, 1'b1, 200);
    pulse_switch();
    clocks(4);
    run_superframes(2);
    @(negedge clk);
    run = 1'b0;
    drain();
  endtask

  // RUN cleared in mid-superframe stops openings; open bursts finish.
  task automatic scenario_stop();
    random_setup(30000, 1'b0, 0);
    pulse_switch();
    clocks(4);
    sf_len = 30000;
    win_wait();
    run = 1'b1;
    while (sf_count != 1) @(negedge clk);
    clocks(12000);
    run = 1'b0;
    clocks(3000);
    run_superframes(2);
    @(negedge clk);
    run = 1'b0;
    drain();
  endtask

  // Plan reads followed at once by other accesses. A plan read takes three
  // clocks, so the access after it checks that no request was taken meanwhile.
  task automatic scenario_window();
    plan_line_t lines[$];
    logic [31:0] low[4];
    logic [31:0] high[4];
    sf_len = 20000;
    write_cfg(7, 1, period_of(40.0), 32'h0123_4567, 16'h2345);
    for (int i = 0; i < 4; i++) begin
      lines.push_back('{carrier: 7, start: 20 + 100 * i, length: 64 + i, modulation: i % 3,
                      uw: i, aperture: 3 * i});
      low[i]  = {8'(63 + i), 20'(20 + 100 * i), 4'd7};
      high[i] = {18'd0, 5'(3 * i), 3'(i), 2'(i % 3), 4'd0};
    end
    write_plan(lines, 900);
    win_expect(16'h2000 + 16'(8 * 900), low[0]);
    win_expect(16'h0C00 + 16'(4 * 7), {11'd0, 11'd4, 10'd900});
    win_expect(16'h2004 + 16'(8 * 901), high[1]);
    win_expect(16'h0800 + 16'(32 * 7) + 16'h4, 32'h0123_4567);
    win_expect(16'h2000 + 16'(8 * 902), low[2]);
    win_write(16'h0800 + 16'(32 * 7) + 16'h14, 32'h0000_0abc);
    win_expect(16'h2004 + 16'(8 * 903), high[3]);
    win_expect(16'h2000 + 16'(8 * 903), low[3]);
    win_expect(16'h2004 + 16'(8 * 900), high[0]);
    win_expect(16'h0800 + 16'(32 * 7) + 16'h14, 32'h0000_0abc);
    win_wait();
    pulse_switch();
    clocks(4);
    run_superframes(1);
    @(negedge clk);
    run = 1'b0;
    drain();
  endtask

  // A burst at 320 clocks per symbol is missed, the carrier goes idle with
  // that burst's need still running, and after a plan switch a burst at 20
  // clocks per symbol opens cold with a shorter need. Its miss comes after
  // its own need, so the feed must end at that need and not the old one.
  task automatic scenario_feed_rate();
    plan_line_t lines[$];
    sf_len = 30000;
    write_cfg(11, 1, period_of(320.0), 32'h0400_0000, 16'h1234);
    lines.push_back('{carrier: 11, start: 40, length: 64, modulation: 1, uw: 0, aperture: 16
                    });
    write_plan(lines, 0);
    pulse_switch();
    clocks(4);
    lines.delete();
    write_cfg(11, 1, period_of(20.0), 32'h0500_0000, 16'h1234);
    lines.push_back('{carrier: 11, start: 500, length: 64, modulation: 1, uw: 0, aperture: 0
                    });
    write_plan(lines, 600);
    force_miss_seq[11] = 0;
    late_miss_seq[11]  = 1;
    win_wait();
    run = 1'b1;
    while (sf_count != 0) @(negedge clk);
    clocks(100);
    pulse_switch();
    while (sf_count != 2) @(negedge clk);
    @(negedge clk);
    run = 1'b0;
    drain();
    if (switch_tickets_old == 0 || switch_tickets_new == 0) fail("switch did not change banks");
  endtask

  // Every carrier due in the same clock, twice per superframe. The openings
  // come one per clock in carrier order, so each request is presented as many
  // clocks late as there are used carriers below it.
  task automatic scenario_open_late();
    plan_line_t lines[$];
    int rank;
    sf_len = 20000;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (c == UNUSED_CARRIER) continue;
      write_cfg(c, 1, period_of(32.0), 0, 16'h1234);
      lines.push_back('{carrier: c, start: 100, length: 128, modulation: 1, uw: 2, aperture: 8
                      });
      lines.push_back('{carrier: c, start: 400, length: 64, modulation: 1, uw: 0, aperture: 8
                      });
    end
    write_plan(lines, 0);
    detect_pct = 100;
    pulse_switch();
    clocks(4);
    run_superframes(3);
    @(negedge clk);
    run = 1'b0;
    drain();
    rank = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (c == UNUSED_CARRIER) continue;
      if (late_seen[c].size() < 4)
        fail($sformatf("carrier %0d opened %0d times", c, late_seen[c].size()));
      foreach (late_seen[c][i]) begin
        if (late_seen[c][i] != rank) begin
          fail($sformatf(
               "carrier %0d opening %0d late %0d, expected %0d", c, i, late_seen[c][i], rank));
        end
      end
      rank++;
    end
  endtask

  // Worst case for the opening delay: at the fastest rate every used carrier
  // has four groups of 17 entries whose openings fall in the same clock
  // (start and aperture rising together), 1,020 entries in all. The first 16
  // of a group are dropped by the payload rule, or in the last group half of
  // them are plan errors, and each costs its carrier one conversion. The
  // group's last entry opens 0, 30, 8 and 0 symbols after the rest.
  task automatic scenario_open_pile();
    plan_line_t lines[$];
    int shift[4] = '{0, 30, 8, 0};
    int late_max;
    sf_len = 40000;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (c == UNUSED_CARRIER) continue;
      write_cfg(c, 1, period_of(20.0), 0, 16'h1234);
      for (int g = 0; g < 4; g++) begin
        int base;
        base = 100 + 400 * g;
        for (int j = 0; j < 16; j++) begin
          lines.push_back('{carrier: (g == 3 && j < 8) ? 16 + c : c, start: base + j, length: 64,
                          modulation: 1, uw: 1, aperture: j});
        end
        lines.push_back('{carrier: c, start: base + 16 + shift[g], length: 64, modulation: 1,
                        uw: 0, aperture: 16});
      end
    end
    write_plan(lines, 0);
    detect_pct = 100;
    follow_dut = 1'b1;
    pulse_switch();
    clocks(4);
    run_superframes(3);
    @(negedge clk);
    run = 1'b0;
    drain();
    late_max = 0;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (c == UNUSED_CARRIER) continue;
      if (follow_tickets[c] != 3 * 60)
        fail($sformatf("carrier %0d had %0d tickets, expected 180", c, follow_tickets[c]));
      foreach (late_seen[c][i]) begin
        if (late_seen[c][i] > late_max) late_max = late_seen[c][i];
      end
    end
    $display("largest presentation delay %0d clocks, %0d dropped for it, largest opening late %0d",
             delay_max, late_drops, late_max);
    if (delay_max < 256) fail("the pile did not delay an entry by 256 clocks");
    if (late_drops == 0) fail("no entry was dropped for its delay");
    if (late_max < 15) fail("no opening was presented more than 14 clocks late");
  endtask

  // Second switch request at every spacing from the first one to three
  // clocks past its switch. A request while the first is pending or in the
  // clock of its switch has no effect, and a later one switches again. The
  // clocks of the switches come from the decision times (RUN rise and
  // SF_LEN, or the strobes and SF_DELAY), checked besides the model.
  longint decision_base;
  longint decision_period;
  int pairs_run = 0;
  int second_switches = 0;

  `include "sd_tb_decision.svh"

  task automatic check_switches(input longint expected[$], input string what);
    if (switch_log.size() != expected.size()) begin
      fail($sformatf(
           "%s: %0d switches at %p, expected %p", what, switch_log.size(), switch_log, expected));
      return;
    end
    foreach (expected[i]) begin
      if (switch_log[i] != expected[i]) begin
        fail($sformatf("%s: switches at %p, expected %p", what, switch_log, expected));
        return;
      end
    end
  endtask

  // First request `ahead` clocks before a decision and the second `spacing`
  // clocks after it. With `hold` the request is repeated in every clock up to
  // the switch, which must still give one switch.
  task automatic switch_pair(input int ahead, input int spacing, input bit hold = 1'b0);
    longint first;
    longint second;
    longint switch_at;
    longint expected  [$];
    first = next_decision(tb_time + ahead + 8) - ahead;
    switch_at = next_decision(first + 1) + BANK_LEAD;
    second = first + spacing;
    expected.push_back(switch_at);
    if (second > switch_at) begin
      expected.push_back(next_decision(second + 1) + BANK_LEAD);
      second_switches++;
    end
    switch_log.delete();
    request_clocks.push_back(first);
    if (hold) begin
      for (longint t = first + 1; t <= switch_at; t++) request_clocks.push_back(t);
    end else begin
      request_clocks.push_back(second);
    end
    while (tb_time <= expected[$] + 2) @(negedge clk);
    check_switches(expected, $sformatf(
                   "first request %0d before the decision, second %0d later%s",
                   ahead,
                   spacing,
                   hold ? " and held" : ""
                   ));
    pairs_run++;
  endtask

  task automatic scenario_switch_again(input bit external);
    plan_line_t lines[$];
    longint span;
    watchdog = 24_000_000;
    sf_len   = BANK_LEAD;
    sf_ext   = external;
    sf_delay = 20000;
    write_cfg(9, 1, period_of(50.0), 32'h0100_0000, 16'h1234);
    lines.push_back('{carrier: 9, start: 20, length: 64, modulation: 1, uw: 0, aperture: 4});
    write_plan(lines, 0);
    pulse_switch();
    clocks(4);
    write_cfg(9, 1, period_of(50.0), 32'h0100_0000, 16'h1234);
    lines[0].modulation = 2;
    write_plan(lines, 10);
    win_wait();
    drive_requests = 1'b1;

    // RUN clear: the switch comes two clocks after the request
    for (int spacing = 1; spacing <= 5; spacing++) begin
      longint first;
      longint expected[$];
      first = tb_time + 4;
      expected.push_back(first + 2);
      if (spacing > 2) expected.push_back(first + spacing + 2);
      switch_log.delete();
      request_clocks.push_back(first);
      request_clocks.push_back(first + spacing);
      clocks(spacing + 10);
      check_switches(expected, $sformatf("RUN clear, second request %0d later", spacing));
    end

    // running
    clocks(4);
    decision_base   = tb_time;
    decision_period = external ? longint'(sf_delay) : longint'(sf_len);
    if (external) begin
      decision_base += 10 + longint'(sf_delay) - BANK_LEAD;
      fork
        begin
          longint next_strobe;
          next_strobe = tb_time + 10;
          while (drive_requests) begin
            while (drive_requests && tb_time < next_strobe) @(negedge clk);
            if (!drive_requests) break;
            sf_strobe = 1'b1;
            @(negedge clk);
            sf_strobe = 1'b0;
            next_strobe += longint'(sf_delay);
          end
        end
      join_none
    end
    run  = 1'b1;

    // first request in the last clock before its decision
    span = BANK_LEAD + 1;
    for (int spacing = 1; spacing <= 64; spacing++) switch_pair(1, spacing);
    for (int spacing = int'(span) - 64; spacing <= int'(span) + 3; spacing++)
      switch_pair(1, spacing);
    switch_pair(1, 1, 1'b1);

    // first request 200 clocks before its decision
    span = BANK_LEAD + 200;
    for (int spacing = 1; spacing <= 8; spacing++) switch_pair(200, spacing);
    for (int spacing = 184; spacing <= 216; spacing++) switch_pair(200, spacing);
    for (int spacing = int'(span) - 16; spacing <= int'(span) + 3; spacing++)
      switch_pair(200, spacing);

    // first request in the decision clock, so it waits for the next decision
    span = decision_period + BANK_LEAD;
    for (int spacing = 1; spacing <= 8; spacing++) switch_pair(0, spacing);
    for (int spacing = int'(decision_period) - 8; spacing <= int'(decision_period) + 8; spacing++)
      switch_pair(0, spacing);
    for (int spacing = int'(span) - 16; spacing <= int'(span) + 3; spacing++)
      switch_pair(0, spacing);

    drive_requests = 1'b0;
    @(negedge clk);
    run = 1'b0;
    drain();
    $display("switch_again: %0d request pairs while running, %0d with a second switch", pairs_run,
             second_switches);
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    model = new(BANK_LEAD);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      force_miss_seq[c] = -1;
      early_detect_seq[c] = -1;
      late_miss_seq[c] = -1;
      active_cycles[c] = 0;
      follow_tickets[c] = 0;
    end
    for (int u = 0; u < UW_ENTRIES; u++) begin
      uw_table[u].symbols = {4{$urandom}};
      uw_table[u].length = (u == 7) ? UW_LEN_RSVD : uw_len_t'(u % 3);
      uw_table[u].threshold = 16'h5000;
      model.uw[u] = uw_table[u];
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "plan";
    time_preset = $value$plusargs("time_start=%d", time_start);
    do_reset();
    case (test_name)
      "plan": scenario_plan();
      "queue": scenario_queue();
      "sf_edge": scenario_sf_edge();
      "feed": scenario_feed();
      "switch": scenario_switch();
      "rate_switch": scenario_rate_switch();
      "ext": scenario_ext();
      "reset": scenario_reset();
      "stop": scenario_stop();
      "window": scenario_window();
      "feed_rate": scenario_feed_rate();
      "open_late": scenario_open_late();
      "open_pile": scenario_open_pile();
      "switch_again": scenario_switch_again(1'b0);
      "switch_again_ext": scenario_switch_again(1'b1);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    clocks(10);

    if (dut_plan_errors != model.plan_errors) begin
      fail($sformatf("plan errors %0d, model %0d", dut_plan_errors, model.plan_errors));
    end
    if (dut_tickets == 0) fail("no tickets");
    if (time_start != 0) begin
      if (time_start >= WRAP || tb_time < WRAP) fail("the run did not cross the wrap of the time base");
      if (dut_tickets == tickets_after_wrap || tickets_after_wrap == 0)
        fail("no tickets on both sides of the wrap");
      $display("time base from %0d, %0d tickets after the wrap", time_start, tickets_after_wrap);
    end
    $display("tickets %0d, openings %0d, plan errors %0d, drops conflict %0d payload %0d queue %0d",
             dut_tickets, model.openings, dut_plan_errors, dut_drops[REASON_PLAN_CONFLICT],
             dut_drops[REASON_PAYLOAD_RULE], dut_drops[REASON_QUEUE_FULL]);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (active_cycles[c] != 0) begin
        $display("enable duty carrier %0d: %0.2f%%", c,
                 100.0 * real'(active_cycles[c]) / real'(window_cycles));
      end
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
