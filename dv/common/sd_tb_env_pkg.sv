package sd_tb_env_pkg;
  import sd_pkg::*;
  import sd_model_pkg::*;

  // ---------------------------------------------------------------------------
  // REGISTER MAP
  // ---------------------------------------------------------------------------
  localparam int REG_ID = 'h000;
  localparam int REG_CTRL = 'h004;
  localparam int REG_STATUS = 'h008;
  localparam int REG_SF_LEN = 'h00C;
  localparam int REG_SF_DELAY = 'h010;
  localparam int REG_SF_COUNT = 'h014;
  localparam int REG_PLAN_SWITCH = 'h018;
  localparam int REG_TIME_LO = 'h01C;
  localparam int REG_TIME_HI = 'h020;
  localparam int REG_FE_CTRL = 'h024;
  localparam int REG_FE_POWER = 'h028;
  localparam int REG_IRQ_STATUS = 'h030;
  localparam int REG_IRQ_ENABLE = 'h034;
  localparam int REG_CARRIER_ACTIVE = 'h038;
  localparam int REG_REC_BASE = 'h040;
  localparam int REG_REC_SIZE = 'h044;
  localparam int REG_REC_RD = 'h048;
  localparam int REG_REC_WR = 'h04C;
  localparam int REG_CNT_DETECTED = 'h050;
  localparam int REG_CNT_MISSED = 'h054;
  localparam int REG_CNT_DROPPED = 'h058;
  localparam int REG_CNT_PLAN_ERROR = 'h05C;
  localparam int REG_CNT_LATE_CORR = 'h060;
  localparam int REG_CNT_BUS_ERROR = 'h064;
  localparam int REG_LLR = 'h100;
  localparam int REG_UW = 'h400;
  localparam int REG_CARRIER_CFG = 'h800;
  localparam int REG_SEGMENT = 'hC00;
  localparam int REG_PLAN = 'h2000;
  localparam int REG_UNMAPPED = 'h1000;

  localparam int unsigned ID_VALUE = 32'h5344_0100;

  localparam int IRQ_REC_WRITTEN = 0;
  localparam int IRQ_PLAN_SWITCHED = 2;
  localparam int IRQ_PLAN_ERROR = 3;
  localparam int IRQ_DROPPED = 4;
  localparam int IRQ_BUS_ERROR = 5;
  localparam int IRQ_MISSED = 8;
  localparam int IRQ_DETECTED = 9;

  localparam int unsigned REC_BASE_ADDR = 32'h1000_0000;
  localparam int unsigned LLR_BASE_ADDR = 32'h2000_0000;
  localparam int unsigned LLR_STRIDE = 32'h0010_0000;

  // ---------------------------------------------------------------------------
  // APB DRIVER
  // ---------------------------------------------------------------------------
  // Drives on the falling edge, samples on the rising edge
  class apb_driver;
    virtual sd_tb_apb_if vif;
    virtual sd_tb_top_if top;
    bit busy;
    int next_ticket;
    int serving;
    int errors;
    int max_wait;

    function new(virtual sd_tb_apb_if vif, virtual sd_tb_top_if top);
      this.vif = vif;
      this.top = top;
    endfunction

    task automatic idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
    endtask

    // First come, first served between the test and the record monitor
    task automatic acquire();
      int ticket = next_ticket++;
      while (busy || serving != ticket) @(negedge vif.clk);
      busy = 1'b1;
    endtask

    task automatic release_bus();
      busy = 1'b0;
      serving++;
    endtask

    // One transfer; t_done is the time base of the clock that completes it
    task automatic access (input bit write, input int addr, input int unsigned wdata,
                           input bit [3:0] strb, output int unsigned rdata, output bit slverr,
                           output longint t_done, input bit aligned = 1'b1);
      int waits = 0;
      acquire();
      if (aligned) @(negedge vif.clk);
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = 16'(addr);
      vif.pwdata = wdata;
      vif.pstrb = write ? strb : 4'b0;
      @(negedge vif.clk);
      vif.penable = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > 64) begin
          $display("ERROR: APB access to 0x%04x never completes", addr);
          errors++;
          break;
        end
      end
      if (waits > max_wait) max_wait = waits;
      rdata  = vif.prdata;
      slverr = vif.pslverr;
      t_done = top.now;
      @(negedge vif.clk);
      idle();
      release_bus();
    endtask

    task automatic write(int addr, int unsigned data, output bit slverr);
      int unsigned rdata;
      longint t;
      access (1'b1, addr, data, 4'hf, rdata, slverr, t);
    endtask

    // A write that must be accepted
    task automatic wr(int addr, int unsigned data);
      bit slverr;
      write(addr, data, slverr);
      if (slverr) begin
        $display("ERROR: APB write 0x%08x to 0x%04x got PSLVERR", data, addr);
        errors++;
      end
    endtask

    task automatic rd(int addr, output int unsigned data);
      bit slverr;
      longint t;
      access (1'b0, addr, 0, 4'h0, data, slverr, t);
      if (slverr) begin
        $display("ERROR: APB read of 0x%04x got PSLVERR", addr);
        errors++;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // AXI SLAVE MEMORY
  // ---------------------------------------------------------------------------
  class axi_aw;
    bit [3:0] id;
    bit [31:0] addr;
    int len;
  endclass

  class axi_beat;
    bit [63:0] data;
    bit [7:0] strb;
    bit last;
  endclass

  class axi_b;
    bit [3:0] id;
    bit [1:0] resp;
    longint due;
  endclass

  class axi_slave;
    virtual sd_tb_axi_if vif;
    virtual sd_tb_top_if top;
    bit [63:0] mem[bit [28:0]];  // 8-byte words
    // Stall knobs, percent of clocks
    int aw_stall;
    int w_stall;
    int b_stall;
    int b_latency_max = 6;
    longint hold_from = -1;  // no AW or W accepted in [hold_from, hold_until)
    longint hold_until = -1;
    longint b_hold_until = -1;  // no write response offered before this clock
    // One-shot error responses on bursts touching an address
    bit [31:0] err_addr[$];
    bit [1:0] err_resp[$];
    int injected;
    axi_aw aw_q[$];
    axi_beat w_q[$];
    axi_b b_q[$];
    int outstanding;
    int max_outstanding;
    int bursts;
    int beats;
    int errors;
    int stalled_clocks;

    function new(virtual sd_tb_axi_if vif, virtual sd_tb_top_if top);
      this.vif = vif;
      this.top = top;
    endfunction

    function void error(string msg);
      errors++;
      $display("ERROR: AXI slave: %s", msg);
    endfunction

    function void reset_channels();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      outstanding = 0;
    endfunction

    function byte read_byte(bit [31:0] addr);
      bit [63:0] w = mem.exists(addr[31:3]) ? mem[addr[31:3]] : 64'h0;
      return w[8*addr[2:0]+:8];
    endfunction

    function bit [63:0] read_word(bit [31:0] addr);
      return mem.exists(addr[31:3]) ? mem[addr[31:3]] : 64'h0;
    endfunction

    function bit holding();
      return top.now >= hold_from && top.now < hold_until;
    endfunction

    // Pair address and data in order and queue the response
    function void complete();
      while (aw_q.size() > 0) begin
        axi_aw a = aw_q[0];
        int n = 0;
        bit have_last = 1'b0;
        axi_b b;
        foreach (w_q[i]) begin
          n++;
          if (w_q[i].last) begin
            have_last = 1'b1;
            break;
          end
        end
        if (!have_last && n < a.len + 1) return;
        if (n != a.len + 1)
          error($sformatf("burst at 0x%08x: AWLEN %0d but WLAST on beat %0d", a.addr, a.len, n));
        b = new();
        b.id = a.id;
        b.resp = 2'b00;
        for (int k = 0; k < n; k++) begin
          axi_beat w = w_q.pop_front();
          bit [31:0] addr = a.addr + 8 * k;
          bit [63:0] old = mem.exists(addr[31:3]) ? mem[addr[31:3]] : 64'h0;
          for (int by = 0; by < 8; by++) if (w.strb[by]) old[8*by+:8] = w.data[8*by+:8];
          mem[addr[31:3]] = old;
        end
        for (int i = 0; i < err_addr.size(); i++) begin
          if (err_addr[i] >= a.addr && err_addr[i] < a.addr + 8 * n) begin
            b.resp = err_resp[i];
            err_addr.delete(i);
            err_resp.delete(i);
            injected++;
            break;
          end
        end
        b.due = top.now + $urandom_range(b_latency_max, 1);
        b_q.push_back(b);
        void'(aw_q.pop_front());
        bursts++;
      end
    endfunction

    task automatic run();
      bit b_taken;
      vif.awready = 1'b0;
      vif.wready = 1'b0;
      vif.bvalid = 1'b0;
      vif.bid = '0;
      vif.bresp = '0;
      forever begin
        @(posedge vif.clk);
        b_taken = 1'b0;
        if (vif.rst_n !== 1'b1) begin
          reset_channels();
        end else begin
          if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
            axi_aw a = new();
            a.id   = vif.awid;
            a.addr = vif.awaddr;
            a.len  = vif.awlen;
            aw_q.push_back(a);
            outstanding++;
            if (outstanding > max_outstanding) max_outstanding = outstanding;
          end
          if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
            axi_beat w = new();
            w.data = vif.wdata;
            w.strb = vif.wstrb;
            w.last = vif.wlast;
            w_q.push_back(w);
            beats++;
          end
          b_taken = vif.bvalid === 1'b1 && vif.bready === 1'b1;
          if (b_taken) begin
            void'(b_q.pop_front());
            outstanding--;
          end
          complete();
        end
        @(negedge vif.clk);
        if (vif.rst_n !== 1'b1) begin
          vif.awready = 1'b0;
          vif.wready  = 1'b0;
          vif.bvalid  = 1'b0;
        end else begin
          bit hold = holding();
          if (hold) stalled_clocks++;
          vif.awready = !hold && ($urandom_range(99, 0) >= aw_stall);
          vif.wready  = !hold && ($urandom_range(99, 0) >= w_stall);
          // A response once offered stays until taken
          if (b_taken) vif.bvalid = 1'b0;
          if (vif.bvalid !== 1'b1 && b_q.size() > 0 && b_q[0].due <= top.now && top.now >= b_hold_until && $urandom_range(
                  99, 0
              ) >= b_stall) begin
            vif.bvalid = 1'b1;
            vif.bid = b_q[0].id;
            vif.bresp = b_q[0].resp;
          end
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // RECORDS
  // ---------------------------------------------------------------------------
  class rec_item;
    int index;  // slot in the record ring
    bit [63:0] w[4];
    int seq;
    int carrier;
    int status;
    int reason;
    bit id_valid;
    int modulation;
    bit llr6;
    int bank;
    int entry;
    int superframe;
    int llr_offset;
    int ring_next;
    int llr_length;
    real freq;  // cycles per symbol
    real phase;  // cycles
    real timing;  // symbols
    int amplitude;
    real snr_db;
    real metric;
    int start_offset;  // half symbols
    int reserved;
    byte llr[];  // decoded LLR values
    longint t_seen;

    function void decode();
      seq = w[0][15:0];
      carrier = w[0][19:16];
      status = w[0][21:20];
      reason = w[0][24:22];
      id_valid = w[0][25];
      modulation = w[0][27:26];
      llr6 = w[0][28];
      bank = w[0][29];
      entry = w[0][39:30];
      superframe = w[0][63:40];
      llr_offset = w[1][23:0];
      ring_next = w[1][47:24];
      llr_length = w[1][63:48];
      freq = real'($signed(w[2][15:0])) / 65536.0;
      phase = real'($signed(w[2][31:16])) / 65536.0;
      timing = real'($signed(w[2][47:32])) / 32768.0;
      amplitude = w[2][63:48];
      snr_db = real'($signed(w[3][15:0])) / 256.0;
      metric = real'(w[3][31:16]) / 256.0;
      start_offset = $signed(w[3][47:32]);
      reserved = w[3][63:48];
    endfunction

    function string describe();
      return $sformatf(
          "carrier %0d seq %0d %s reason %0d id %0d sf %0d entry %0d bank %0d llr %0d@%0d next %0d",
          carrier,
          seq,
          (status == 0) ? "detected" : (status == 1) ? "missed" : (status == 2) ?
          "dropped" : "status 3",
          reason,
          id_valid,
          superframe,
          entry,
          bank,
          llr_length,
          llr_offset,
          ring_next
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  class est_sample;
    int  carrier;
    real phase_err;  // cycles, before the carrier's constant is removed
    real amp_ratio;
    real phase_tol;  // cycles
    real amp_tol_db;
    int  seq;
    bit  phase_valid;
  endclass

  class scoreboard;
    predictor pred;
    int pos[16];
    int errors;
    int llr_size[16];
    int alloc[16];  // expected next ring offset per carrier
    bit alloc_known[16];
    // Counts
    int n_records;
    int n_status[3];
    int n_reason[8];
    int n_detected_expected;
    int n_detected_present;  // detected among bursts that were sent
    int n_present;
    int n_false;  // detections of noise-only apertures
    int n_noise;
    longint bits_total;
    longint bit_errors;
    longint bits_measured;  // on carriers in measure_mask
    longint errors_measured;
    int measure_mask = 16'hffff;
    bit strict_bits = 1'b1;
    bit strict_detect = 1'b1;
    bit check_est = 1'b1;
    int slip_bursts;
    int slip_checked;  // bursts that the symbol slip check applied to
    int slip_key[$];  // carrier * 65536 + seq of each slipped burst
    // Phase residual over the payload, from the estimates
    real phase_sq_sum;
    longint phase_sq_count;
    est_sample est[$];
    int max_report = 30;
    int cover_hits[string];
    int failed_checks[string];  // errors per kind of check
    string required_cover[$];  // cover points the test fails without
    bit ring_loose[16];  // LLR offset and RING_NEXT not checked
    // Records (key carrier * 65536 + seq) of bursts in flight at a change of
    // their carrier's ring: LLR offset and RING_NEXT are not checked, and the
    // allocations after them continue at their RING_NEXT
    bit ring_loose_rec[int];
    bit in_run[16];  // last record of the carrier was a drop-run record
    int run_bank[16];  // bank of the ticket behind that record

    function new(predictor pred);
      this.pred = pred;
    endfunction

    function void error(string msg, string kind = "other");
      errors++;
      if (failed_checks.exists(kind)) failed_checks[kind]++;
      else failed_checks[kind] = 1;
      if (errors <= max_report) $display("ERROR: %s", msg);
    endfunction

    function void new_epoch();
      for (int c = 0; c < 16; c++) begin
        pos[c] = 0;
        alloc[c] = 0;
        alloc_known[c] = 1'b1;
      end
      ring_loose_rec.delete();
    endfunction

    function real phase_tol_cycles(tx_burst b);
      real es = undb(b.esn0_db);
      int  l = b.uw_len;
      real var0 = 2.0 * (2.0 * l - 1.0) / (l * (l + 1.0)) / (2.0 * es);
      return (5.0 * $sqrt(2.0 * var0) + 3.0 * PI / 180.0) / TWO_PI;
    endfunction

    function real freq_tol(tx_burst b);
      real es = undb(b.esn0_db);
      int  l = b.uw_len;
      real sigma = $sqrt(6.0 / (es * l * (l * l - 1.0))) / TWO_PI;
      return 5.0 * $sqrt(2.0) * sigma + 3.0e-4;
    endfunction

    function real amp_tol_db(tx_burst b);
      real es = undb(b.esn0_db);
      return 1.0 + db(1.0 + 5.0 * $sqrt(1.0 / (2.0 * b.uw_len * es))) * 2.0;
    endfunction

    function real snr_tol_db(tx_burst b);
      return 1.5 + 5.0 * 4.343 * $sqrt(1.0 / b.uw_len);
    endfunction

    // Estimator noise on the timing, and one clock of doubt in the time reference
    function real timing_tol(tx_burst b);
      real es = undb(b.esn0_db);
      return 0.05 + 5.0 / (2.0 * $sqrt(b.uw_len * es)) + 1.0 / b.period;
    endfunction

    // Half an sd_mf input sample in symbols: the on-time grid's distance from
    // the opening instant after a cold opening
    function real grid_tol(tx_burst b);
      return 4.0 * (2.0 ** decim_of_period(b.cfg.sym_period)) / b.period;
    endfunction

    function int allowed_bit_errors(tx_burst b);
      real ber = theory_ber(b.entry.modulation, b.esn0_db - 2.0);
      return int'($floor(5.0 * ber * b.llr_count()));
    endfunction

    // What was sent in a burst, and the distance in symbols from the true end
    // of the carrier's previous sent burst and to the true start of its next
    function string neighbours(tx_burst b);
      real earlier = 1.0e9;
      real later = 1.0e9;
      string mods[3] = '{"pi/2-BPSK", "QPSK", "8PSK"};
      string opening = "possibly warm";
      if (b.cold) opening = "cold";
      foreach (pred.bursts[b.carrier][i]) begin
        tx_burst o = pred.bursts[b.carrier][i];
        if (o == null || o == b || !o.present) continue;
        if (o.t0 < b.t0 && (b.t0 - o.t0 - o.nsym * o.period) / b.period < earlier)
          earlier = (b.t0 - o.t0 - o.nsym * o.period) / b.period;
        if (o.t0 > b.t0 && (o.t0 - b.t0 - b.nsym * b.period) / b.period < later)
          later = (o.t0 - b.t0 - b.nsym * b.period) / b.period;
      end
      return $sformatf(
          "%s, %.1f clocks per symbol, %0d symbols, UW %0d, A %0d, start %.2f, frequency %.4f, %s opening, gaps %s and %s symbols",
          mods[b.entry.modulation],
          b.period,
          b.nsym,
          b.uw_len,
          b.entry.aperture,
          b.delta + b.tau,
          b.f_off,
          opening,
          (earlier > 1.0e8) ? "-" : $sformatf(
              "%.1f", earlier
          ),
          (later > 1.0e8) ? "-" : $sformatf(
              "%.1f", later
          )
      );
    endfunction

    function void check_estimates(rec_item r, tx_burst b);
      real f_true = b.f_off;
      real offset_true = b.delta + b.tau;
      // The record places the UW start at D on the on-time grid: the start
      // offset is within a half symbol of 2D and D minus the timing is whole.
      real d_grid = $floor(r.start_offset / 2.0 - r.timing + 0.5) + r.timing;
      real grid = b.cold ? grid_tol(b) : 1.0;
      real snr_true = b.esn0_db;
      real snr_floor = 25.0;
      est_sample e = new();
      if (fabs(r.freq - f_true) > freq_tol(b))
        error($sformatf(
              "carrier %0d seq %0d: frequency %.5f, sent %.5f, tolerance %.5f cycles/symbol (%s)",
              r.carrier,
              r.seq,
              r.freq,
              f_true,
              freq_tol(
                  b
              ),
              neighbours(
                  b
              )
              ), "frequency");
      if (r.timing <= -0.5 - 1.0 / 32768.0 || r.timing > 0.5 + 1.0 / 32768.0)
        error($sformatf(
              "carrier %0d seq %0d: timing %.4f outside (-0.5, 0.5]", r.carrier, r.seq, r.timing),
              "timing");
      if (fabs(d_grid - offset_true) > grid + timing_tol(b))
        error($sformatf(
              "carrier %0d seq %0d: start offset %0d half symbols and timing %.3f put the UW start at %.3f symbols, sent at %.3f (%s; tolerance %.3f)",
              r.carrier,
              r.seq,
              r.start_offset,
              r.timing,
              d_grid,
              offset_true,
              neighbours(
                  b
              ),
              grid + timing_tol(
                  b
              )
              ), "start offset");
      if (snr_true > snr_floor) begin
        if (r.snr_db < snr_floor - snr_tol_db(b))
          error($sformatf(
                "carrier %0d seq %0d: Es/N0 %.2f dB, sent %.2f dB (%s)",
                r.carrier,
                r.seq,
                r.snr_db,
                snr_true,
                neighbours(
                    b
                )
                ), "Es/N0");
      end else if (fabs(r.snr_db - snr_true) > snr_tol_db(b))
        error($sformatf(
              "carrier %0d seq %0d: Es/N0 %.2f dB, sent %.2f dB, tolerance %.2f (%s)",
              r.carrier,
              r.seq,
              r.snr_db,
              snr_true,
              snr_tol_db(
                  b
              ),
              neighbours(
                  b
              )
              ), "Es/N0");
      if (r.metric + 1.0 / 256.0 < pred.uw_table[b.entry.uw].threshold / 4096.0 * b.uw_len / 2.0)
        error($sformatf(
              "carrier %0d seq %0d: metric %.3f below the threshold's %.3f",
              r.carrier,
              r.seq,
              r.metric,
              pred.uw_table[b.entry.uw].threshold / 4096.0 * b.uw_len / 2.0
              ), "metric");
      e.carrier = r.carrier;
      e.seq = r.seq;
      e.phase_err = r.phase - b.phase0;
      e.phase_valid = (b.cfg.nco_freq == 0);
      e.phase_tol = phase_tol_cycles(b);
      e.amp_ratio = (b.amp > 0.0 && r.amplitude > 0) ? real'(r.amplitude) / b.amp : 0.0;
      e.amp_tol_db = amp_tol_db(b);
      if (r.amplitude == 0)
        error($sformatf("carrier %0d seq %0d: amplitude 0", r.carrier, r.seq), "amplitude");
      est.push_back(e);
    endfunction

    // Phase error of the estimates projected over the payload, per symbol
    function void phase_residual(rec_item r, tx_burst b, real constant);
      for (int n = b.uw_len; n < b.nsym; n++) begin
        real err = wrap_half(r.phase + r.freq * n - constant - b.phase_at(n));
        phase_sq_sum += (err * 360.0) ** 2;
        phase_sq_count++;
      end
    endfunction

    // Decided symbols (LLR signs) against the sent ones, as multiples of the
    // constellation's symmetry angle. A run of SLIP_RUN symbols turned by one
    // nonzero multiple, or more than SLIP_WINDOW / 4 symbol errors in any
    // SLIP_WINDOW symbols, is a slip. Checked where BER(Es/N0 - 2 dB) < 1%,
    // where noise alone gives either with a probability below 1e-15.
    localparam int SLIP_RUN = 8;
    localparam int SLIP_WINDOW = 32;

    function bit slip_found(rec_item r, tx_burst b, output string what);
      int nb = bits_per_symbol(b.entry.modulation);
      int steps = (b.entry.modulation == 0) ? 2 : (b.entry.modulation == 1) ? 4 : 8;
      int ns = b.payload_symbols();
      int rot[];
      int run = 0;
      int best_run = 0;
      int best_end = 0;
      int best_rot = 0;
      int in_window = 0;
      int worst_window = 0;
      int worst_at = 0;
      what = "";
      if (ns < SLIP_WINDOW || theory_ber(b.entry.modulation, b.esn0_db - 2.0) >= 0.01) return 1'b0;
      slip_checked++;
      rot = new[ns];
      for (int s = 0; s < ns; s++) begin
        int  d[3] = '{0, 0, 0};
        bit  erased = 1'b0;
        int  n = b.uw_len + s;
        real dr;
        real di;
        real ang;
        for (int j = 0; j < nb; j++) begin
          if (r.llr[s*nb+j] == 0) erased = 1'b1;
          d[j] = (r.llr[s*nb+j] < 0) ? 1 : 0;
        end
        map_symbol(b.entry.modulation, d[0], d[1], d[2], n, dr, di);
        ang = $atan2(di * b.sym_re[n] - dr * b.sym_im[n], dr * b.sym_re[n] + di * b.sym_im[n]);
        rot[s] = erased ? -1 : (int'($floor(ang / TWO_PI * steps + 0.5)) + steps) % steps;
      end
      for (int s = 0; s < ns; s++) begin
        if (rot[s] > 0 && s > 0 && rot[s] == rot[s-1]) run++;
        else run = (rot[s] > 0) ? 1 : 0;
        if (run > best_run) begin
          best_run = run;
          best_end = s;
          best_rot = rot[s];
        end
        in_window += (rot[s] != 0);
        if (s >= SLIP_WINDOW) in_window -= (rot[s-SLIP_WINDOW] != 0);
        if (s >= SLIP_WINDOW - 1 && in_window > worst_window) begin
          worst_window = in_window;
          worst_at = s - SLIP_WINDOW + 1;
        end
      end
      if (best_run >= SLIP_RUN)
        what = $sformatf(
            "payload symbols %0d to %0d decided turned by %0d/%0d of a cycle",
            best_end - best_run + 1,
            best_end,
            best_rot,
            steps
        );
      else if (worst_window > SLIP_WINDOW / 4)
        what = $sformatf(
            "%0d of the %0d payload symbols from %0d decided wrong", worst_window, SLIP_WINDOW, worst_at
        );
      return what != "";
    endfunction

    function void check_llrs(rec_item r, tx_burst b);
      int n = b.llr_count();
      int errs = 0;
      int first_half = 0;
      int second_half = 0;
      bit slip;
      string slip_what;
      int first_wrong = -1;
      if (r.llr.size() != n) begin
        error($sformatf(
              "carrier %0d seq %0d: %0d LLRs read, expected %0d", r.carrier, r.seq, r.llr.size(), n
              ), "LLR count");
        return;
      end
      for (int i = 0; i < n; i++) begin
        int decided = (r.llr[i] < 0) ? 1 : 0;
        if (r.llr[i] == 0 || decided != b.bits[i]) begin
          if (errs == 0) first_wrong = i;
          errs++;
          if (i < n / 2) first_half++;
          else second_half++;
        end
      end
      bits_total += n;
      bit_errors += errs;
      if (measure_mask[r.carrier]) begin
        bits_measured += n;
        errors_measured += errs;
      end
      // A cycle slip turns most of the rest of the payload wrong. It is told
      // from noise only where the channel alone gives few errors.
      slip = slip_found(r, b, slip_what);
      if (second_half > n / 8 && n >= 64 && theory_ber(
              b.entry.modulation, b.esn0_db - 2.0
          ) < 0.01) begin
        slip_bursts++;
        slip_key.push_back(r.carrier * 65536 + r.seq);
        error($sformatf(
              "carrier %0d seq %0d: %0d of %0d bits wrong in the second half, a cycle slip (%s, walk %.3f cycles, Es/N0 %.1f dB)",
              r.carrier,
              r.seq,
              second_half,
              n - n / 2,
              neighbours(
                  b
              ),
              b.walk_rate * b.payload_symbols(),
              b.esn0_db
              ), "cycle slip");
      end else if (slip) begin
        slip_bursts++;
        slip_key.push_back(r.carrier * 65536 + r.seq);
        error($sformatf("carrier %0d seq %0d: %s, a cycle slip (%s)", r.carrier, r.seq, slip_what,
                        neighbours(b)), "cycle slip");
      end else if (strict_bits && errs > allowed_bit_errors(b)) begin
        int nb = bits_per_symbol(b.entry.modulation);
        int k0 = (first_wrong / nb) * nb;
        string llrs = "";
        for (int i = k0; i < k0 + nb; i++) llrs = {llrs, $sformatf(" %0d(%0d)", r.llr[i], b.bits[i])};
        $display("  first wrong LLR %0d, payload symbol %0d of %0d, LLRs (sent bits) of that symbol:%s",
                 first_wrong, first_wrong / nb, b.payload_symbols(), llrs);
        error($sformatf(
              "carrier %0d seq %0d: %0d bit errors in %0d at Es/N0 %.1f dB, at most %0d allowed (%s)",
              r.carrier,
              r.seq,
              errs,
              n,
              b.esn0_db,
              allowed_bit_errors(
                  b
              ),
              neighbours(
                  b
              )
              ), "bit errors");
      end
    endfunction

    function void check(rec_item r);
      exp_record x;
      int bit_of;
      int c = r.carrier;
      n_records++;
      if (r.status < 3) n_status[r.status]++;
      n_reason[r.reason]++;
      if (!carrier_valid(c)) begin
        error($sformatf("record for carrier %0d: %s", c, r.describe()), "order");
        return;
      end
      if (pos[c] >= pred.expected[c].size()) begin
        error($sformatf("unexpected record %s", r.describe()), "order");
        return;
      end
      x = pred.expected[c][pos[c]];
      pos[c]++;
      // Identity and order
      if (r.seq != x.seq) begin
        error($sformatf(
              "carrier %0d: record seq %0d, expected %0d (%s)", c, r.seq, x.seq, r.describe()),
              "order");
        return;
      end
      bit_of = outcome_bit(r.status, r.reason);
      if (r.status == 1 && r.reason != 0) bit_of = 0;
      if (r.status == 0 && r.reason != 0) bit_of = 0;
      if ((bit_of & x.allowed) == 0)
        error($sformatf("%s, expected %s", r.describe(), x.describe()), "outcome");
      if (r.status == 2 && r.reason == 3 && !r.id_valid) begin
        // Drop-run record: only sequence, carrier, status, reason and RING_NEXT are set
        if (r.w[0][63:25] != 0 || r.w[1][23:0] != 0 || r.w[1][63:48] != 0 || r.w[2] != 0 || r.w[3] != 0)
          error($sformatf("drop-run record with fields set: %s", r.describe()), "fields");
      end else if (!r.id_valid || r.superframe != x.superframe || r.entry != x.entry || r.bank != x.bank)
        error($sformatf(
              "%s, expected identity sf %0d entry %0d bank %0d",
              r.describe(),
              x.superframe,
              x.entry,
              x.bank
              ), "identity");
      if (r.reserved != 0)
        error($sformatf("carrier %0d seq %0d: reserved field %0d", c, r.seq, r.reserved), "fields");
      if (x.burst != null && x.burst.present) begin
        n_present++;
        if (r.status == 0 || (r.status == 2 && r.reason >= 4)) n_detected_present++;
      end
      if (x.burst != null && !x.burst.present) begin
        n_noise++;
        if (r.status == 0 || (r.status == 2 && r.reason >= 4)) n_false++;
      end
      check_ring(r, x);
      sample_cover(r, x);
      if (r.status == 0) begin
        if (x.burst == null) return;
        check_identity_fields(r, x.burst);
        if (r.llr_length != x.burst.llr_bytes())
          error($sformatf(
                "%s: LLR length %0d, expected %0d", r.describe(), r.llr_length, x.burst.llr_bytes()
                ), "fields");
        if (x.burst.present) begin
          check_llrs(r, x.burst);
          if (check_est) check_estimates(r, x.burst);
        end
      end else if (r.status == 1 || (r.status == 2 && r.reason <= 3)) begin
        // No detection: no estimates, metric, modulation, LLR6 or allocation
        if (r.w[2] != 0 || r.w[3] != 0 || r.llr_length != 0 || r.modulation != 0 || r.llr6 != 0 ||
            r.llr_offset != 0)
          error($sformatf(
                "%s: estimates, modulation, LLR6 or LLR fields set on a burst without detection",
                r.describe()
                ), "fields");
      end else begin
        // Dropped after its detection
        if (r.llr_length != 0)
          error($sformatf("%s: dropped burst reports LLRs", r.describe()), "fields");
        if (r.reason == 4 && r.llr_offset != 0)
          error($sformatf("%s: LLR offset without an allocation", r.describe()), "fields");
        if (x.burst != null) begin
          check_identity_fields(r, x.burst);
          if (x.burst.present && check_est) check_estimates(r, x.burst);
        end
      end
    endfunction

    // Modulation and LLR width of a burst that was detected
    function void check_identity_fields(rec_item r, tx_burst b);
      if (r.modulation != b.entry.modulation || r.llr6 != b.cfg.llr6)
        error($sformatf(
              "%s: modulation %0d LLR6 %0d, expected %0d %0d",
              r.describe(),
              r.modulation,
              r.llr6,
              b.entry.modulation,
              b.cfg.llr6
              ), "fields");
    endfunction

    function void hit(string name);
      if (cover_hits.exists(name)) cover_hits[name]++;
      else cover_hits[name] = 1;
    endfunction

    // Cover points of the test plan, counted from records and the model's draws
    function void sample_cover(rec_item r, exp_record x);
      tx_burst b = x.burst;
      hit($sformatf("status_%0d_reason_%0d", r.status, r.reason));
      if (r.id_valid == 0) hit("drop_run_record");
      // A drop run that takes tickets of both banks
      if (r.status == 2 && r.reason == 3 && !r.id_valid) begin
        if (in_run[r.carrier] && run_bank[r.carrier] != x.bank) hit("drop_run_across_plan_switch");
        in_run[r.carrier] = 1'b1;
        run_bank[r.carrier] = x.bank;
      end else in_run[r.carrier] = 1'b0;
      if (b == null || r.status != 0) return;
      hit($sformatf("detected_mod_%0d", b.entry.modulation));
      hit($sformatf("detected_decim_%0d", decim_of_period(b.cfg.sym_period)));
      hit($sformatf("detected_rolloff_%0d", b.cfg.rolloff));
      hit($sformatf("detected_uw_%0d", b.uw_len));
      hit($sformatf("detected_llr%0d", b.cfg.llr6 ? 6 : 4));
      if (b.entry.aperture == 0) hit("detected_aperture_0");
      if (b.entry.aperture == 16) hit("detected_aperture_16");
      if (b.entry.aperture > 0 && fabs(fabs(b.delta + b.tau) - b.entry.aperture) < 1.0e-6)
        hit("detected_aperture_edge");
      if (b.walk_rate != 0.0) hit("detected_phase_walk");
      if (r.seq > 0 && pos[r.carrier] >= 2) begin
        exp_record p = pred.expected[r.carrier][pos[r.carrier]-2];
        if (p.burst != null && p.burst.t_end == b.t_s) hit("detected_back_to_back");
        if (p.burst != null && p.bank != x.bank) hit("detected_after_plan_switch");
      end
      if (b.t_end > b.t_sf + pred.frames[0].t_next - pred.frames[0].t_start)
        hit("detected_straddles_superframe");
      if (r.llr_offset + r.llr_length > llr_size[r.carrier]) hit("llr_ring_wrap");
      if (b.cfg.nco_freq != 0) hit("detected_nco_offset");
      if (!b.cfg.win_track) hit("detected_window_fixed");
      hit($sformatf("detected_rate_%0dksym", int'(64000.0 / b.period)));
      if (b.t_open < b.t_sf) hit("detected_opening_prev_superframe");
      if (b.t_open < b.t_sf && pred.bank_at(b.t_open) >= 0 && pred.bank_at(b.t_open) != x.bank)
        hit("detected_opening_across_plan_switch");
      if (b.entry.start == 0 && b.entry.aperture == 16) hit("detected_s0_a16");
      if (pred.bank_at(b.t_end) >= 0 && pred.bank_at(b.t_end) != x.bank)
        hit("detected_across_plan_switch");
      // Total walk beyond pi/M, in cycles 1/(2M)
      if (fabs(b.walk_rate * b.payload_symbols()) > 1.0 / (2.0 * (1 << bits_per_symbol(
              b.entry.modulation
          ))))
        hit("detected_walk_past_pi_over_m");
      begin
        int up = plan_gen::adjacent_up(r.carrier);
        int down = (r.carrier == 0) ? 15 : (r.carrier == 9) ? -1 : r.carrier - 1;
        if (!pred.bk.strong_mask[r.carrier] && ((up >= 0 && pred.bk.strong_mask[up]) ||
                                                (down >= 0 && pred.bk.strong_mask[down])))
          hit("detected_beside_strong_neighbour");
      end
    endfunction

    function void require_cover(string name);
      required_cover.push_back(name);
    endfunction

    function void check_required();
      foreach (required_cover[i])
      if (!cover_hits.exists(required_cover[i]))
        error($sformatf("cover point %s not reached", required_cover[i]), "cover");
    endfunction

    function void report_cover();
      foreach (cover_hits[name]) $display("COVER %s %0d", name, cover_hits[name]);
    endfunction

    // LLR allocation follows the carrier's previous record. A burst allocates
    // when its header reaches sd_dma, so every detected burst and every burst
    // dropped for LLR overflow or bus error has an allocation, none dropped
    // before or for LLR space has one, and a ring overflow in sd_est may come
    // before or after the header.
    function void check_ring(rec_item r, exp_record x);
      int c = r.carrier;
      int size = llr_size[c];
      int bytes = (r.status == 0) ? r.llr_length : (x.burst != null) ? x.burst.llr_bytes() : 0;
      int step = ((bytes + 7) / 8) * 8;
      bit with_alloc = r.status == 0 || (r.status == 2 && (r.reason == 5 || r.reason == 7));
      bit maybe_alloc = r.status == 2 && r.reason == 6;
      int expect_next;
      int at;
      if (ring_loose[c]) return;
      if (ring_loose_rec.exists(c * 65536 + r.seq)) begin
        alloc[c] = r.ring_next;
        alloc_known[c] = 1'b1;
        return;
      end
      if (size == 0) begin
        if (r.ring_next != 0 || r.llr_offset != 0)
          error($sformatf("%s: LLR ring fields set on a carrier without a ring", r.describe()),
                "ring");
        return;
      end
      // An offset at or beyond LLR_SIZE counts as 0, after a smaller size
      // was written; RING_NEXT is always below LLR_SIZE
      at = (alloc[c] >= size) ? 0 : alloc[c];
      if (r.ring_next >= size)
        error($sformatf("%s: RING_NEXT %0d at or beyond LLR_SIZE %0d", r.describe(), r.ring_next, size),
              "ring");
      if (with_alloc || (maybe_alloc && r.ring_next != at)) begin
        if (alloc_known[c] && r.llr_offset != at)
          error($sformatf("%s: LLR offset %0d, expected %0d", r.describe(), r.llr_offset, at),
                "ring");
        expect_next = (r.llr_offset + step) % size;
        if (r.ring_next != expect_next)
          error($sformatf("%s: RING_NEXT %0d, expected %0d", r.describe(), r.ring_next, expect_next
                ), "ring");
        alloc[c] = r.ring_next;
        alloc_known[c] = 1'b1;
      end else if (alloc_known[c] && r.ring_next != at)
        error($sformatf(
              "%s: RING_NEXT %0d, expected %0d (no allocation)", r.describe(), r.ring_next, at
              ), "ring");
    endfunction

    // Every predicted record has arrived
    function void final_check(bit complete = 1'b1);
      if (!complete) return;
      for (int c = 0; c < 16; c++) begin
        if (pos[c] < pred.expected[c].size())
          error($sformatf(
                "carrier %0d: %0d of %0d records missing, first %s",
                c,
                pred.expected[c].size() - pos[c],
                pred.expected[c].size(),
                pred.expected[c][pos[c]].describe()
                ), "missing record");
      end
    endfunction

    // Phase up to one constant per carrier, amplitude up to one gain per carrier
    function void fit_estimates();
      for (int c = 0; c < 16; c++) begin
        real sc = 0.0;
        real ss = 0.0;
        real constant;
        real log_gain = 0.0;
        int  n_phase = 0;
        int  n_amp = 0;
        foreach (est[i]) begin
          if (est[i].carrier != c) continue;
          if (est[i].phase_valid) begin
            sc += $cos(TWO_PI * est[i].phase_err);
            ss += $sin(TWO_PI * est[i].phase_err);
            n_phase++;
          end
          if (est[i].amp_ratio > 0.0) begin
            log_gain += db(est[i].amp_ratio);
            n_amp++;
          end
        end
        constant = $atan2(ss, sc) / TWO_PI;
        if (n_amp > 0) log_gain /= n_amp;
        foreach (est[i]) begin
          if (est[i].carrier != c) continue;
          if (est[i].phase_valid && n_phase > 1) begin
            real d = wrap_half(est[i].phase_err - constant);
            if (fabs(d) > est[i].phase_tol)
              error($sformatf(
                    "carrier %0d seq %0d: phase %.1f degrees from the carrier's common phase, tolerance %.1f",
                    c,
                    est[i].seq,
                    d * 360.0,
                    est[i].phase_tol * 360.0
                    ), "phase");
          end
          if (est[i].amp_ratio > 0.0 && n_amp > 1 && fabs(
                  db(est[i].amp_ratio) - log_gain
              ) > est[i].amp_tol_db)
            error($sformatf(
                  "carrier %0d seq %0d: amplitude %.2f dB from the carrier's common gain, tolerance %.2f",
                  c,
                  est[i].seq,
                  db(
                      est[i].amp_ratio
                  ) - log_gain,
                  est[i].amp_tol_db
                  ), "amplitude");
        end
      end
    endfunction

    function void report();
      string kinds = "";
      check_required();
      $display("records %0d: detected %0d, missed %0d, dropped %0d; bits %0d, errors %0d",
               n_records, n_status[0], n_status[1], n_status[2], bits_total, bit_errors);
      report_cover();
      foreach (failed_checks[kind])
      kinds = {kinds, (kinds == "") ? "" : ", ", $sformatf("%s %0d", kind, failed_checks[kind])};
      $display("scoreboard checks failed: %s", (kinds == "") ? "none" : kinds);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // RECORD MONITOR
  // ---------------------------------------------------------------------------
  // Acts as the host: reads REC_WR, decodes records and LLRs from memory, and
  // hands ring space back through LLR_RD and REC_RD
  class rec_monitor;
    apb_driver apb;
    axi_slave mem;
    scoreboard sb;
    virtual sd_tb_top_if top;
    int unsigned rec_base;
    int rec_size;
    int rd_index;
    int unsigned llr_base[16];
    int llr_size[16];
    bit enabled;
    bit consume = 1'b1;  // move the read pointers
    int poll_interval = 256;
    int seen;
    rec_item items[$];
    bit hammer;  // rewrite the read pointers between polls
    int last_next[16];  // RING_NEXT of the carrier's last record
    int hammer_writes;
    // After REC_SIZE is written at or below REC_WR, REC_WR counts as 0 until
    // the first record is written into the smaller ring
    bit stale_wr_ok;
    // Records taken as the hardware wrote them, in the order of their
    // writes, for rings resized while records are in flight: a test's port
    // watcher queues each record whose write was acknowledged, with its
    // address, its words from the bus and the REC_RD value that frees its slot
    bit by_address;
    int unsigned addr_q[$];
    int next_q[$];
    bit [63:0] words_q[$][4];

    function new(apb_driver apb, axi_slave mem, scoreboard sb, virtual sd_tb_top_if top);
      this.apb = apb;
      this.mem = mem;
      this.sb  = sb;
      this.top = top;
    endfunction

    function rec_item fetch(int k);
      return fetch_at(rec_base + 32 * k, k);
    endfunction

    function rec_item fetch_at(int unsigned addr, int k);
      bit [63:0] w[4];
      for (int i = 0; i < 4; i++) w[i] = mem.read_word(addr + 8 * i);
      return fetch_words(w, k);
    endfunction

    // A record from its four words, with its LLRs from memory
    function rec_item fetch_words(bit [63:0] w[4], int k);
      rec_item r = new();
      r.index = k;
      r.w = w;
      r.decode();
      if (top != null) r.t_seen = top.now;
      if (r.status == 0 && carrier_valid(r.carrier) && llr_size[r.carrier] > 0) begin
        int n = r.llr_length;
        int count;
        int c = r.carrier;
        count = r.llr6 ? n : 2 * n;
        // An odd count of 4-bit LLRs leaves the last nibble as padding
        if (!r.llr6 && sb.pos[c] < sb.pred.expected[c].size() &&
            sb.pred.expected[c][sb.pos[c]].burst != null)
          count = sb.pred.expected[c][sb.pos[c]].burst.llr_count();
        if (!r.llr6 && count > 2 * n) count = 2 * n;
        r.llr = new[count];
        for (int i = 0; i < count; i++) begin
          int  byte_index = r.llr6 ? i : i / 2;
          int  ofs = (r.llr_offset + byte_index) % llr_size[c];
          byte v = mem.read_byte(llr_base[c] + ofs);
          if (r.llr6) r.llr[i] = v;
          else begin
            bit [3:0] nib = (i % 2 == 0) ? v[3:0] : v[7:4];
            r.llr[i] = byte'($signed(nib));
          end
        end
      end
      return r;
    endfunction

    // One record read and handed back
    task automatic take(rec_item r);
      items.push_back(r);
      sb.check(r);
      seen++;
      if (rd_index == 0) sb.hit("record_ring_wrap");
      if (carrier_valid(r.carrier)) last_next[r.carrier] = r.ring_next;
      if (consume) begin
        if (carrier_valid(r.carrier)) apb.wr(REG_LLR + 16 * r.carrier + 8, r.ring_next);
        apb.wr(REG_REC_RD, rd_index);
      end
    endtask

    task automatic service();
      int unsigned wr;
      apb.rd(REG_REC_WR, wr);
      wr &= 16'hffff;
      if (by_address) begin
        while (addr_q.size() > 0) begin
          int unsigned a = addr_q.pop_front();
          bit [63:0] w[4];
          rec_item r;
          // w = words_q.pop_front() in the declaration loses words in Verilator 5.052
          w = words_q[0];
          void'(words_q.pop_front());
          r = fetch_words(w, int'((a - rec_base) / 32));
          rd_index = next_q.pop_front();
          take(r);
        end
        return;
      end
      if (wr >= rec_size && stale_wr_ok) wr = 0;
      if (wr >= rec_size) begin
        $display("ERROR: REC_WR %0d outside a ring of %0d", wr, rec_size);
        sb.errors++;
        return;
      end
      if (rd_index >= rec_size) rd_index = 0;
      while (rd_index != wr) begin
        rec_item r = fetch(rd_index);
        stale_wr_ok = 1'b0;
        rd_index = (rd_index + 1) % rec_size;
        take(r);
      end
    endtask

    // Writes of the current pointer values, which move nothing, so that
    // they meet hardware record and LLR writes in the same clock
    task automatic rewrite_pointers(int clocks);
      longint t_end = top.now + clocks;
      int c = 0;
      while (top.now < t_end) begin
        if (!(enabled && consume && top.rst_n === 1'b1)) begin
          @(posedge top.clk);
          continue;
        end
        apb.wr(REG_REC_RD, rd_index);
        if (carrier_valid(c)) apb.wr(REG_LLR + 16 * c + 8, last_next[c]);
        hammer_writes += 2;
        c = (c + 1) % 16;
      end
    endtask

    task automatic run();
      forever begin
        if (hammer) rewrite_pointers(poll_interval);
        else repeat (poll_interval) @(posedge top.clk);
        if (enabled && top.rst_n === 1'b1) service();
      end
    endtask
  endclass
  // ---------------------------------------------------------------------------
  // LANE TAP
  // ---------------------------------------------------------------------------
  // What one burst looked like at the unit ports inside its lane
  class tap_burst;
    int carrier;
    int seq;
    int s0 = -1;  // symbol number of the opening item after sd_mf
    bit cold;
    int peak_sym = -1;
    int peak_mid;
    longint t_det;
    bit have_hdr;
    real freq;  // cycles per symbol
    real phase;  // cycles
    real phase_payload;
    real timing;  // symbols
    int amplitude;
    real snr_db;
    int start_offset;
    int llr_mant;
    int llr_exp;
    real est_re[int];  // sd_est output by symbol index
    real est_im[int];
    real trk_re[int];  // sd_trk output by symbol index
    real trk_im[int];
    int llr[$];  // sd_map output in order
  endclass

  // Filled by the tap module bound into every lane
  class lane_tap;
    static bit enabled;
    static tap_burst bursts[int];
    static int est_seq[16];
    static int trk_seq[16];
    static int map_seq[16];
    static real mf_re[int];  // sd_mf output, key carrier * 131072 + 2 * symbol + mid
    static real mf_im[int];
    static int seam_sym[int];  // symbol number of the seam, key carrier * 65536 + ticket
    static int dump_carrier = -1;  // stream dump of one carrier (+dump_carrier=N)
    static int dump_fd[3];  // sd_chan, sd_tune and sd_mf outputs

    static function void dump_open(int carrier);
      string names[3] = '{"chan", "tune", "mf"};
      dump_carrier = carrier;
      foreach (names[i]) dump_fd[i] = $fopen($sformatf("dump_%s_%0d.txt", names[i], carrier), "w");
    endfunction

    static function void chan_sample(bit lane, chan_item_t c, longint now);
      int re = int'(c.data.re);
      int im = int'(c.data.im);
      if (dump_carrier < 0 || 8 * lane + c.channel != dump_carrier) return;
      $fdisplay(dump_fd[0], "%0d %0d %0d", now, re, im);
    endfunction

    static function void tune_sample(tune_item_t m, longint now);
      int re = int'(m.data.re);
      int im = int'(m.data.im);
      if (dump_carrier < 0 || m.carrier != dump_carrier) return;
      $fdisplay(dump_fd[1], "%0d %0d %0d %0d %0d", now, re, im, m.open, m.cold);
    endfunction

    static function tap_burst get(int carrier, int seq);
      int key = carrier * 65536 + seq;
      if (!bursts.exists(key)) begin
        bursts[key] = new();
        bursts[key].carrier = carrier;
        bursts[key].seq = seq;
      end
      return bursts[key];
    endfunction

    static function bit has(int carrier, int seq);
      return bursts.exists(carrier * 65536 + seq);
    endfunction

    static function void clear();
      bursts.delete();
      mf_re.delete();
      mf_im.delete();
      seam_sym.delete();
    endfunction

    static function void mf_sample(mf_item_t m, longint now);
      int key = m.carrier * 131072 + 2 * m.sym + m.mid;
      int re = int'(m.data.re);
      int im = int'(m.data.im);
      if (dump_carrier >= 0 && m.carrier == dump_carrier)
        $fdisplay(dump_fd[2], "%0d %0d %0d %0d %0d %0d %0d", now, m.sym, m.mid, re, im, m.open, m.seam);
      mf_re[key] = real'(m.data.re);
      mf_im[key] = real'(m.data.im);
      if (m.seam) seam_sym[m.carrier*65536+m.ticket] = m.sym;
    endfunction

    static function void opening(int carrier, int seq, int sym, bit cold);
      tap_burst t = get(carrier, seq);
      t.s0 = sym;
      t.cold = cold;
    endfunction

    static function void detection(int carrier, int seq, int sym, int mid, longint now);
      tap_burst t = get(carrier, seq);
      t.peak_sym = sym;
      t.peak_mid = mid;
      t.t_det = now;
    endfunction

    static function void header(burst_hdr_t h);
      tap_burst t = get(h.carrier, h.desc.seq);
      t.have_hdr = 1'b1;
      t.freq = real'(h.freq) / 65536.0;
      t.phase = real'(h.phase) / 65536.0;
      t.phase_payload = real'(h.phase_payload) / 65536.0;
      t.timing = real'(h.timing) / 32768.0;
      t.amplitude = h.amplitude;
      t.snr_db = real'(h.snr_db) / 256.0;
      t.start_offset = h.start_offset;
      t.llr_mant = h.llr_mant;
      t.llr_exp = h.llr_exp;
    endfunction

    static function void est_symbol(sym_item_t s, burst_hdr_t h);
      tap_burst t;
      if (s.first) begin
        est_seq[s.carrier] = h.desc.seq;
        header(h);
      end
      if (s.dropped) return;
      t = get(s.carrier, est_seq[s.carrier]);
      t.est_re[s.index] = real'(s.data.re);
      t.est_im[s.index] = real'(s.data.im);
    endfunction

    static function void trk_symbol(sym_item_t s, map_hdr_t h);
      tap_burst t;
      if (s.first) trk_seq[s.carrier] = h.desc.seq;
      if (s.dropped) return;
      t = get(s.carrier, trk_seq[s.carrier]);
      t.trk_re[s.index] = real'(s.data.re);
      t.trk_im[s.index] = real'(s.data.im);
    endfunction

    static function void llrs(llr_item_t l, dma_hdr_t h);
      tap_burst t;
      if (l.first) map_seq[l.carrier] = h.desc.seq;
      if (l.dropped) return;
      t = get(l.carrier, map_seq[l.carrier]);
      for (int i = 0; i < l.count; i++) t.llr.push_back(int'($signed(l.llr[6*i+:6])));
    endfunction
  endclass
endpackage
