  // ---------------------------------------------------------------------------
  // COVER POINTS REQUIRED PER TEST
  // ---------------------------------------------------------------------------
  // Points that a test exists for and reaches on its default plusargs
  function void require_plan_covers(string test);
    case (test)
      "smoke":
      require('{"status_0_reason_0", "detected_back_to_back", "detected_nco_offset",
                "detected_beside_strong_neighbour", "detected_rate_1000ksym", "detected_rolloff_1",
                "detected_mod_1"});
      "miss": require('{"status_1_reason_0", "status_2_reason_1", "status_2_reason_2"});
      "axi_drop":
      require('{"status_2_reason_4", "status_2_reason_5", "status_2_reason_7", "llr_ring_wrap"});
      "axi_stall_all": require('{"status_2_reason_5"});
      "plan_switch": require('{"status_2_reason_1", "detected_straddles_superframe"});
      "b2b": require('{"detected_aperture_16", "detected_rate_3200ksym", "detected_rate_2000ksym"});
      "edge":
      require('{"detected_decim_0", "detected_decim_1", "detected_decim_2", "detected_decim_4"});
      "walk": require('{"detected_phase_walk", "detected_mod_1"});
      "drop_run": require('{"record_ring_wrap"});
      "power": require('{"detected_aperture_0", "detected_aperture_16", "detected_rate_3200ksym"});
      "carrier0":
      require('{"detected_mod_0", "detected_mod_1", "detected_mod_2", "detected_rate_200ksym",
                "detected_rate_3200ksym", "detected_beside_strong_neighbour"});
      "opening": require('{"detected_aperture_edge", "detected_back_to_back", "detected_aperture_16"});
      "seam_8psk": require('{"detected_mod_2", "detected_uw_32"});
      "random": require('{"status_0_reason_0"});
      "slip_qpsk_uw32":
      require('{"detected_window_fixed", "detected_uw_32", "detected_mod_1", "detected_after_plan_switch",
                "detected_rate_3200ksym", "detected_rate_2000ksym"});
      "gate_mix":
      require('{"detected_mod_0", "detected_mod_1", "detected_mod_2", "detected_llr4",
                "detected_llr6", "detected_uw_64"});
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // PORT HELPERS
  // ---------------------------------------------------------------------------
  function int ring_mod(int value, int size);
    return ((value % size) + size) % size;
  endfunction

  // A write whose bytes arrive in one to four strobed parts, with garbage in
  // the bytes that are not strobed
  task automatic split_write(int addr, int unsigned data);
    bit [3:0] left = 4'hf;
    bit slverr;
    while (left != 0) begin
      bit [3:0] part = 4'($urandom()) & left;
      int unsigned noise = $urandom();
      int unsigned value = 0;
      if (part == 0) continue;
      for (int i = 0; i < 4; i++) value[8*i+:8] = part[i] ? data[8*i+:8] : noise[8*i+:8];
      strobe_write(addr, value, part, slverr);
      if (slverr) env.error($sformatf("PSLVERR on a strobed write to 0x%04x", addr));
      left &= ~part;
    end
  endtask

  // A full-word write to a settings or segment window, after partial writes
  // of garbage that the window must ignore
  task automatic window_write(int addr, int unsigned data);
    bit slverr;
    repeat ($urandom_range(2, 0)) begin
      bit [3:0] part = 4'($urandom_range(14, 1));
      strobe_write(addr, $urandom(), part, slverr);
      if (slverr) env.error($sformatf("PSLVERR on a partial write to 0x%04x", addr));
    end
    env.apb.wr(addr, data);
  endtask

  // Setup of program_common, every register written in strobed parts
  task automatic program_common_strobed();
    int unsigned w[5];
    env.apb.wr(REG_CTRL, 0);
    split_write(REG_SF_LEN, env.sf_len);
    for (int u = 0; u < 8; u++) begin
      env.uw[u].words(w);
      for (int i = 0; i < 5; i++) split_write(REG_UW + 32 * u + 4 * i, w[i]);
    end
    split_write(REG_REC_BASE, REC_BASE_ADDR);
    split_write(REG_REC_SIZE, env.rec_ring_size);
    split_write(REG_REC_RD, 0);
    env.mon.rec_base = REC_BASE_ADDR;
    env.mon.rec_size = env.rec_ring_size;
    env.mon.rd_index = 0;
    for (int c = 0; c < 16; c++) begin
      split_write(REG_LLR + 16 * c, LLR_BASE_ADDR + c * LLR_STRIDE);
      split_write(REG_LLR + 16 * c + 4, env.llr_ring_size[c]);
      split_write(REG_LLR + 16 * c + 8, 0);
      env.mon.llr_base[c] = LLR_BASE_ADDR + c * LLR_STRIDE;
      env.mon.llr_size[c] = env.llr_ring_size[c];
      env.sb.llr_size[c]  = env.llr_ring_size[c];
    end
    split_write(REG_IRQ_ENABLE, 32'h3ff);
    for (int a = REG_CNT_DETECTED; a <= REG_CNT_BUS_ERROR; a += 4) env.apb.wr(a, 0);
    env.apb.wr(REG_IRQ_STATUS, 32'h3ff);
  endtask

  // Shadow bank with strobed plan words and garbage partial writes ahead of
  // every settings and segment word
  task automatic write_bank_strobed(plan_bank b);
    int unsigned w[6];
    bit [63:0] e;
    for (int c = 0; c < 16; c++) begin
      b.cfg[c].words(w);
      for (int i = 0; i < 6; i++) window_write(REG_CARRIER_CFG + 32 * c + 4 * i, w[i]);
      window_write(REG_SEGMENT + 4 * c, b.segment_word(c));
    end
    foreach (b.entries[i]) begin
      e = b.entries[i].word();
      split_write(REG_PLAN + 8 * i, e[31:0]);
      split_write(REG_PLAN + 8 * i + 4, e[63:32]);
    end
  endtask

  // start_plan with a bank already written
  task automatic run_written_plan(plan_bank b, int n_frames);
    longint t_done;
    env.request_switch();
    env.set_run(1'b1, t_done);
    env.t_run = t_done + 1;
    env.t_sf0 = env.t_run + BANK_LEAD;
    env.frames_planned = n_frames;
    for (int n = 0; n < n_frames; n++) env.pred.add_frame(n, real'(env.t_sf(n)), env.sf_len, b, env.shadow_bank);
    env.shadow_bank ^= 1;
    env.pred.schedule();
    env.mon.enabled = 1'b1;
  endtask

  // Counters and interrupts against the records seen since item first
  task automatic check_epoch(int first);
    int d;
    int m;
    int x;
    env.sb.final_check(1'b1);
    env.record_counts(first, d, m, x);
    env.check_counters(d, m, x);
  endtask

  // ---------------------------------------------------------------------------
  // BYTE STROBES ON EVERY ACCESS TYPE
  // ---------------------------------------------------------------------------
  // Read-only registers ignore writes with any strobes and give no PSLVERR
  task automatic strobe_read_only();
    int addr[$] = '{REG_ID, REG_STATUS, REG_SF_COUNT, REG_TIME_HI, REG_CARRIER_ACTIVE, REG_REC_WR,
                    REG_LLR + 16 * 0 + 12, REG_LLR + 16 * 9 + 12, REG_LLR + 16 * 15 + 12};
    int front_end[2] = '{REG_FE_POWER, REG_FE_POWER + 4};
    int unsigned value[$];
    int unsigned v;
    bit slverr;
    longint t;
    foreach (addr[i]) begin
      env.apb.rd(addr[i], v);
      value.push_back(v);
    end
    foreach (addr[i]) begin
      for (int s = 0; s < 16; s++) begin
        strobe_write(addr[i], $urandom(), 4'(s), slverr);
        if (slverr) env.error($sformatf("PSLVERR on a write to read-only 0x%04x", addr[i]));
      end
      check_reg(addr[i], value[i], "read-only register after strobed writes");
    end
    // The time base runs on through writes to TIME_LO
    for (int s = 0; s < 16; s++) begin
      strobe_write(REG_TIME_LO, 0, 4'(s), slverr);
      if (slverr) env.error("PSLVERR on a write to TIME_LO");
    end
    env.apb.access(1'b0, REG_TIME_LO, 0, 4'h0, v, slverr, t);
    if (longint'(v) > t || longint'(v) < t - 2)
      env.error($sformatf("TIME_LO %0d read in clock %0d after writes to it", v, t));
    foreach (front_end[i]) begin
      strobe_write(front_end[i], $urandom(), 4'($urandom()), slverr);
      if (slverr) env.error($sformatf("PSLVERR on a write to read-only 0x%04x", front_end[i]));
    end
    env.sb.hit("apb_read_only_strobes");
  endtask

  // Read-write registers not covered by strobe_registers, a write without
  // strobes on each, and the reserved UW words
  task automatic strobe_read_write();
    int addr[$] = '{REG_CTRL, REG_REC_RD, REG_LLR + 16 * 0 + 8, REG_LLR + 16 * 15 + 4,
                    REG_LLR + 16 * 15 + 8, REG_UW + 32 * 7 + 12};
    int unsigned data_mask[$] = '{32'hffff_fffe, 32'hffff_ffff, 32'hffff_fff8, 32'hffff_fff8,
                                  32'hffff_fff8, 32'hffff_ffff};
    int unsigned mask[$] = '{32'h0000_0002, 32'h0000_ffff, 32'h00ff_ffff, 32'h00ff_ffff,
                             32'h00ff_ffff, 32'hffff_ffff};
    int others[$] = '{REG_SF_LEN, REG_SF_DELAY, REG_FE_CTRL, REG_IRQ_ENABLE, REG_REC_BASE,
                      REG_REC_SIZE, REG_LLR + 16 * 3, REG_UW + 32 * 5 + 16};
    bit slverr;
    foreach (addr[i]) begin
      int unsigned value = 32'h0;
      env.apb.wr(addr[i], 0);
      for (int s = 0; s < 16; s++) begin
        int unsigned data = $urandom() & data_mask[i];
        strobe_write(addr[i], data, 4'(s), slverr);
        if (slverr) env.error($sformatf("PSLVERR on a strobed write to 0x%04x", addr[i]));
        value = merge(value, data, 4'(s)) & mask[i];
        check_reg(addr[i], value, $sformatf("strobes %04b", s));
      end
      env.apb.wr(addr[i], 0);
    end
    // No strobe, no change
    foreach (others[i]) begin
      int unsigned old_value;
      env.apb.rd(others[i], old_value);
      strobe_write(others[i], ~old_value, 4'h0, slverr);
      if (slverr) env.error($sformatf("PSLVERR on a write without strobes to 0x%04x", others[i]));
      check_reg(others[i], old_value, "write without strobes");
    end
    // Reserved UW words
    for (int u = 0; u < 8; u += 7) begin
      for (int word = 5; word < 8; word++) begin
        strobe_write(REG_UW + 32 * u + 4 * word, $urandom(), 4'($urandom_range(15, 1)), slverr);
        if (slverr) env.error("PSLVERR on a write to a reserved UW word");
        check_reg(REG_UW + 32 * u + 4 * word, 0, "reserved UW word");
      end
    end
    env.sb.hit("apb_read_write_strobes");
  endtask

  // Plan words of several entries with every strobe pattern, and no strobes
  // at all
  task automatic strobe_plan_window();
    int entries[$] = '{0, 1, 511, 512, 1023};
    bit slverr;
    foreach (entries[i]) begin
      for (int half = 0; half < 2; half++) begin
        int a = REG_PLAN + 8 * entries[i] + 4 * half;
        int unsigned keep = half ? 32'h0000_3fff : 32'hffff_ffff;
        int unsigned value = $urandom() & keep;
        env.apb.wr(a, value);
        for (int s = 0; s < 16; s++) begin
          int unsigned data = $urandom();
          strobe_write(a, data, 4'(s), slverr);
          if (slverr) env.error($sformatf("PSLVERR on a strobed plan write to 0x%04x", a));
          value = merge(value, data, 4'(s)) & keep;
          check_reg(a, value, $sformatf("plan word, strobes %04b", s));
        end
      end
    end
    env.sb.hit("apb_plan_window_strobes");
  endtask

  // Strobed writes to the shadow windows while a switch is pending. Each
  // must get PSLVERR and change nothing, which the records of the new bank
  // show.
  task automatic refused_while_pending(plan_bank b);
    bit slverr;
    int unsigned v;
    int refused = 0;
    repeat (24) begin
      int e = $urandom_range(b.entries.size() - 1, 0);
      int a = REG_PLAN + 8 * e + 4 * $urandom_range(1, 0);
      strobe_write(a, $urandom(), 4'($urandom_range(15, 1)), slverr);
      if (!slverr) env.error($sformatf("strobed plan write to 0x%04x accepted while a switch is pending", a));
      else refused++;
      a = ($urandom_range(1, 0) == 0) ? REG_SEGMENT + 4 * $urandom_range(15, 0) :
          REG_CARRIER_CFG + 32 * $urandom_range(15, 0) + 4 * $urandom_range(5, 0);
      strobe_write(a, $urandom(), 4'hf, slverr);
      if (!slverr) env.error($sformatf("window write to 0x%04x accepted while a switch is pending", a));
    end
    env.apb.rd(REG_STATUS, v);
    if (!v[2]) env.error("STATUS.SWITCH_PENDING clear after the refused writes");
    if (refused > 0) env.sb.hit("apb_plan_strobes_refused_pending");
  endtask

  // Read-only writes and writes without strobes while the plan runs: RUN,
  // REC_WR, LLR_WR and SF_COUNT must not move, which the records show
  task automatic poke_while_running(longint t_end);
    int ro[$] = '{REG_ID, REG_STATUS, REG_SF_COUNT, REG_TIME_LO, REG_TIME_HI, REG_CARRIER_ACTIVE,
                  REG_REC_WR};
    bit slverr;
    int pokes = 0;
    while (env.top.now < t_end) begin
      int pick = $urandom_range(9, 0);
      env.clocks($urandom_range(900, 100));
      if (pick < 7) strobe_write(ro[pick], $urandom(), 4'($urandom()), slverr);
      else if (pick == 7) strobe_write(REG_LLR + 16 * $urandom_range(15, 0) + 12, $urandom(), 4'hf, slverr);
      else if (pick == 8) strobe_write(REG_CTRL, 0, 4'h0, slverr);
      else strobe_write(REG_CTRL, 32'hffff_fff0, 4'b1110, slverr);
      if (slverr) env.error("PSLVERR on a write while running");
      pokes++;
    end
    $display("%0d writes to read-only registers and unstrobed CTRL bytes while running", pokes);
  endtask

  task automatic apb_access();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank a;
    plan_bank b;
    int unsigned v;
    k.periods = '{20.0, 32.0, 64.0};
    k.len_min = 96;
    k.len_max = 256;
    k.max_bursts = 6;
    k.b2b_percent = 40;
    k.load = 0.4;
    k.llr6_random = 1'b1;
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    env.rec_ring_size = 16;
    require('{"apb_read_only_strobes", "apb_read_write_strobes", "apb_plan_window_strobes",
              "apb_plan_strobes_refused_pending", "apb_strobed_programming",
              "detected_after_plan_switch"});
    env.reset(8, 1'b1);
    strobe_read_only();
    strobe_read_write();
    strobe_plan_window();

    // Everything programmed in strobed parts, then checked by a run
    g = new(k, env.sf_len);
    a = g.make(env.uw);
    b = same_settings(g, a, k);
    program_common_strobed();
    write_bank_strobed(a);
    run_written_plan(a, 2);
    env.apb.rd(REG_CTRL, v);
    if (v != 1) env.error($sformatf("CTRL 0x%0x after RUN was set", v));
    fork
      poke_while_running(env.t_sf(3) - 4096);
    join_none

    // Second bank in strobed parts, switch at superframe 2
    env.wait_time(env.t_sf(0) + 4096);
    write_bank_strobed(b);
    env.wait_time(env.t_sf(1) - BANK_LEAD + 2048);
    env.request_switch();
    env.pred.add_frame(2, real'(env.t_sf(2)), env.sf_len, b, env.shadow_bank);
    env.frames_planned = 3;
    env.pred.schedule();
    env.shadow_bank ^= 1;
    refused_while_pending(b);

    env.wait_time(env.t_sf(3) - 2048);
    env.apb.rd(REG_CTRL, v);
    if (v != 1) env.error($sformatf("CTRL 0x%0x after unstrobed writes", v));
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 2) env.error($sformatf("SF_COUNT %0d late in superframe 2", v));
    env.stop_at_frame(3);
    env.wait_idle();
    check_epoch(0);
    env.sb.hit("apb_strobed_programming");
  endtask

  // ---------------------------------------------------------------------------
  // RING POINTERS WRITTEN WHILE HARDWARE FILLS THE RINGS
  // ---------------------------------------------------------------------------
  // Software pointers as last written at the APB port, with their history
  int sw_rec_rd;
  int sw_llr_rd[16];
  longint llr_rd_time[16][$];
  int llr_rd_value[16][$];
  // Ring position after the last record of each carrier written to memory
  int hw_next[16];
  // Record slots: the next one the hardware should write
  int rec_slot_next;
  int rec_slot_max_used;  // most records written and not yet read back
  // Same-clock meetings of moving pointer writes and hardware ring writes
  int moving_rec_races;
  int moving_llr_races;
  bit llr_move_at[16][longint];
  int llr_beats_checked;
  int ring_violations;

  function void ring_violation(string msg);
    ring_violations++;
    env.error(msg);
  endfunction

  function int sw_llr_rd_at(int c, longint t);
    int v = 0;
    for (int i = 0; i < llr_rd_time[c].size(); i++) begin
      if (llr_rd_time[c][i] > t) break;
      v = llr_rd_value[c][i];
    end
    return v;
  endfunction

  function void clear_ring_watch();
    sw_rec_rd = 0;
    rec_slot_next = 0;
    for (int c = 0; c < 16; c++) begin
      sw_llr_rd[c] = 0;
      hw_next[c] = 0;
      llr_rd_time[c].delete();
      llr_rd_value[c].delete();
      llr_move_at[c].delete();
    end
  endfunction

  // Watches the APB and AXI ports. A record write must not fill the slot
  // before REC_RD, and an LLR beat must not land in the space of a record that
  // is already in memory and not yet consumed.
  task automatic watch_rings();
    virtual sd_tb_apb_if apb = env.apb.vif;
    axi_aw aw_q[$];
    bit [63:0] w_data[$];
    longint w_time[$];
    int w_rd[$][16];
    int w_next[$][16];
    bit b_rec[$];
    int beat = 0;
    bit [63:0] rec_words[int][4];
    clear_ring_watch();
    forever begin
      bit rec_aw;
      bit rec_w;
      bit rec_b = 1'b0;
      @(posedge env.top.clk);
      if (env.top.rst_n !== 1'b1) begin
        aw_q.delete();
        w_data.delete();
        w_time.delete();
        w_rd.delete();
        w_next.delete();
        b_rec.delete();
        rec_words.delete();
        beat = 0;
        clear_ring_watch();
        continue;
      end

      // Record handshakes of this clock. A W beat leading its AW counts as
      // an LLR beat here, which only undercounts.
      rec_aw = env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1 && env.axi.awaddr >= REC_BASE_ADDR &&
          env.axi.awaddr < REC_BASE_ADDR + 32 * env.rec_ring_size;
      rec_w = env.axi.wvalid === 1'b1 && env.axi.wready === 1'b1 && w_data.size() == 0 && aw_q.size() > 0 &&
          aw_q[0].addr >= REC_BASE_ADDR && aw_q[0].addr < REC_BASE_ADDR + 32 * env.rec_ring_size;
      if (env.axi.bvalid === 1'b1 && env.axi.bready === 1'b1 && b_rec.size() > 0) rec_b = b_rec.pop_front();

      // Pointer writes, in effect from this clock on
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1 &&
          apb.pstrb === 4'hf && apb.pslverr !== 1'b1) begin
        if (apb.paddr == REG_REC_RD) begin
          if (int'(apb.pwdata[15:0]) != sw_rec_rd && (rec_aw || rec_w || rec_b)) moving_rec_races++;
          sw_rec_rd = apb.pwdata[15:0];
        end
        if (apb.paddr >= REG_LLR && apb.paddr < REG_LLR + 256 && apb.paddr[3:0] == 4'h8) begin
          int c = (apb.paddr - REG_LLR) / 16;
          int value = apb.pwdata[23:0];
          if (value != sw_llr_rd[c]) llr_move_at[c][env.top.now] = 1'b1;
          sw_llr_rd[c] = value;
          llr_rd_time[c].push_back(env.top.now);
          llr_rd_value[c].push_back(value);
        end
      end

      // Record slots in order, never the one before REC_RD
      if (env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1) begin
        axi_aw a = new();
        a.addr = env.axi.awaddr;
        a.len = env.axi.awlen;
        aw_q.push_back(a);
        b_rec.push_back(rec_aw);
        if (rec_aw) begin
          for (int i = 0; i <= a.len; i++) begin
            int ofs = a.addr - REC_BASE_ADDR + 8 * i;
            int slot = ofs / 32;
            int held;
            if (ofs % 32 != 0) continue;
            if (slot != rec_slot_next)
              ring_violation($sformatf("record written to slot %0d, expected slot %0d", slot, rec_slot_next));
            if ((slot + 1) % env.rec_ring_size == sw_rec_rd)
              ring_violation($sformatf("record written to slot %0d with REC_RD %0d: the ring was full", slot,
                                       sw_rec_rd));
            held = ring_mod(slot + 1 - sw_rec_rd, env.rec_ring_size);
            if (held > rec_slot_max_used) rec_slot_max_used = held;
            rec_slot_next = (slot + 1) % env.rec_ring_size;
          end
        end
      end

      // Data beats with the pointers of their own clock
      if (env.axi.wvalid === 1'b1 && env.axi.wready === 1'b1) begin
        w_data.push_back(env.axi.wdata);
        w_time.push_back(env.top.now);
        w_rd.push_back(sw_llr_rd);
        w_next.push_back(hw_next);
      end
      while (aw_q.size() > 0 && w_data.size() > 0) begin
        bit [31:0] addr = aw_q[0].addr + 8 * beat;
        bit [63:0] data = w_data.pop_front();
        longint t = w_time.pop_front();
        int rd_then[16] = w_rd.pop_front();
        int next_then[16] = w_next.pop_front();
        if (addr >= REC_BASE_ADDR && addr < REC_BASE_ADDR + 32 * env.rec_ring_size) begin
          int slot = (addr - REC_BASE_ADDR) / 32;
          int word = ((addr - REC_BASE_ADDR) % 32) / 8;
          rec_words[slot][word] = data;
          if (word == 1) begin
            int c = rec_words[slot][0][19:16];
            if (carrier_valid(c)) hw_next[c] = data[47:24];
          end
        end else if (addr >= LLR_BASE_ADDR && addr < LLR_BASE_ADDR + 16 * LLR_STRIDE) begin
          int c = (addr - LLR_BASE_ADDR) / LLR_STRIDE;
          int size = env.llr_ring_size[c];
          int ofs = (addr - LLR_BASE_ADDR) % LLR_STRIDE;
          if (size > 0) begin
            int held = ring_mod(next_then[c] - rd_then[c], size);
            llr_beats_checked++;
            if (ofs >= size)
              ring_violation($sformatf("LLR beat of carrier %0d at offset %0d, ring of %0d bytes", c, ofs, size));
            else if (ring_mod(ofs - rd_then[c], size) < held)
              ring_violation($sformatf(
                             "LLR beat of carrier %0d at offset %0d in clock %0d overwrites space held by software (LLR_RD %0d, records up to %0d)",
                             c, ofs, t, rd_then[c], next_then[c]));
            if (llr_move_at[c].exists(t)) moving_llr_races++;
          end
        end
        if (beat == aw_q[0].len) begin
          void'(aw_q.pop_front());
          beat = 0;
        end else beat++;
      end
    end
  endtask

  // Every LLR-space drop against the free space that software left. The
  // allocation of a burst follows that of its predecessor, happens after the
  // opening and before the record, and LLR_RD only frees space, so the free
  // space at the header lies between its values at those two instants.
  function void check_llr_space(int first);
    int fit_checked = 0;
    for (int i = first; i < env.mon.items.size(); i++) begin
      rec_item r = env.mon.items[i];
      exp_record x;
      int c = r.carrier;
      int size = env.llr_ring_size[c];
      int prev_next = 0;
      int bytes;
      int alloc;
      int free_open;
      int free_seen;
      if (!carrier_valid(c) || size == 0 || r.seq >= env.pred.expected[c].size()) continue;
      x = env.pred.expected[c][r.seq];
      if (x.burst == null) continue;
      for (int j = i - 1; j >= first; j--) begin
        if (env.mon.items[j].carrier == c) begin
          prev_next = env.mon.items[j].ring_next;
          break;
        end
      end
      bytes = (r.status == 0) ? r.llr_length : x.burst.llr_bytes();
      alloc = ((bytes + 7) / 8) * 8;
      free_open = ring_mod(sw_llr_rd_at(c, longint'(x.t_open) - 2) - prev_next - 8, size);
      free_seen = ring_mod(sw_llr_rd_at(c, r.t_seen) - prev_next - 8, size);
      if (r.status == 2 && r.reason == 4) begin
        if (alloc <= free_open)
          env.error($sformatf("%s: dropped for LLR space with %0d bytes free at the opening, %0d needed",
                              r.describe(), free_open, alloc));
        if (alloc > size - 8) env.sb.hit("llr_space_never_fits");
        else env.sb.hit("llr_space_ring_full");
      end
      if (r.status == 0) begin
        fit_checked++;
        if (alloc > free_seen)
          env.error($sformatf("%s: %0d bytes allocated with at most %0d free", r.describe(), alloc, free_seen));
        if (alloc == size - 8) env.sb.hit("llr_alloc_fills_ring");
      end
    end
    $display("LLR space checked on %0d detected bursts", fit_checked);
  endfunction

  // The host frees ring space itself, aimed at the hardware's writes: as an
  // LLR burst of a carrier is accepted on AW, it moves that carrier's LLR_RD
  // towards the RING_NEXT of the last record read, eight bytes per write for
  // up to eight writes, and as a record write is
  // accepted, it moves REC_RD, so the writes land among the burst's beats.
  // Whatever is left is freed every 512 clocks. Nothing is freed while
  // host_free is clear.
  bit host_free = 1'b1;

  task automatic race_host();
    longint last_sweep = 0;
    forever begin
      int c = -1;
      bit record = 1'b0;
      @(posedge env.top.clk);
      if (env.top.rst_n !== 1'b1 || !env.mon.enabled || !host_free) continue;
      if (env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1) begin
        if (env.axi.awaddr >= REC_BASE_ADDR && env.axi.awaddr < REC_BASE_ADDR + 32 * env.rec_ring_size)
          record = 1'b1;
        else if (env.axi.awaddr >= LLR_BASE_ADDR && env.axi.awaddr < LLR_BASE_ADDR + 16 * LLR_STRIDE)
          c = (env.axi.awaddr - LLR_BASE_ADDR) / LLR_STRIDE;
      end
      if (c >= 0 && env.mon.last_next[c] != sw_llr_rd[c]) begin
        // Eight bytes at a time while the burst's beats go by
        repeat (8) begin
          int size = env.llr_ring_size[c];
          int left = ring_mod(env.mon.last_next[c] - sw_llr_rd[c], size);
          if (left == 0) break;
          env.apb.wr(REG_LLR + 16 * c + 8, (left > 8) ? (sw_llr_rd[c] + 8) % size : env.mon.last_next[c]);
        end
      end else if (record && env.mon.rd_index != sw_rec_rd) env.apb.wr(REG_REC_RD, env.mon.rd_index);
      else if (env.top.now - last_sweep >= 512) begin
        last_sweep = env.top.now;
        for (int k = 0; k < 16; k++)
          if (carrier_valid(k) && env.mon.last_next[k] != sw_llr_rd[k])
            env.apb.wr(REG_LLR + 16 * k + 8, env.mon.last_next[k]);
        if (env.mon.rd_index != sw_rec_rd) env.apb.wr(REG_REC_RD, env.mon.rd_index);
      end
    end
  endtask

  // Stretches in which the host frees nothing
  task automatic host_phases(longint slow[$]);
    for (int i = 0; i + 1 < slow.size(); i += 2) begin
      env.wait_time(slow[i]);
      host_free = 1'b0;
      env.wait_time(slow[i+1]);
      host_free = 1'b1;
    end
  endtask

  task automatic ring_race();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    longint slow[$];
    int sizes[3] = '{1024, 2048, 4096};
    int unsigned v;
    int tight = 6;
    int biggest = 0;
    k.periods = '{20.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.len_min = 96;
    k.len_max = 400;
    k.max_bursts = 10;
    k.b2b_percent = 50;
    k.load = 0.6;
    k.llr6_random = 1'b1;
    k.no_signal_percent = 10;
    env.rec_ring_size = 6;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"ring_pointer_race_rec_rd", "ring_pointer_race_llr_rd", "record_ring_full",
              "llr_space_ring_full", "llr_space_never_fits", "status_2_reason_4", "llr_ring_wrap",
              "record_ring_wrap"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    // Rings of 1 to 4 KB, and carrier 6 sized so that its largest burst only
    // fits an empty ring
    for (int c = 0; c < 16; c++) env.llr_ring_size[c] = sizes[c % 3];
    foreach (b.per_carrier[tight][i]) begin
      plan_entry e = b.per_carrier[tight][i];
      int n = (e.length - env.uw[e.uw].length()) * bits_per_symbol(e.modulation);
      int bytes = b.cfg[tight].llr6 ? n : (n + 1) / 2;
      if (e.length - env.uw[e.uw].length() >= PAYLOAD_MIN && bytes > biggest) biggest = bytes;
    end
    env.llr_ring_size[tight] = ((biggest + 7) / 8) * 8 + 8;
    if (env.llr_ring_size[tight] < 64) env.llr_ring_size[tight] = 64;
    // Carrier 12 with a ring of 128 bytes, which most bursts never fit
    env.llr_ring_size[12] = 128;
    $display("LLR rings: %0d bytes on carrier %0d, 128 bytes on carrier 12, 1, 2 and 4 KB on the others",
             env.llr_ring_size[tight], tight);
    env.mon.poll_interval = 16;
    env.mon.consume = 1'b0;
    fork
      watch_rings();
      race_host();
    join_none
    program_common_strobed();
    env.start_plan(b, 3);
    // Two stretches without reading, then fast reading again
    slow = '{env.t_sf(0) + 30000, env.t_sf(0) + 60000, env.t_sf(1) + 40000, env.t_sf(1) + 52000};
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][i]) begin
        exp_record r = env.pred.expected[c][i];
        bit near_slow = 1'b0;
        for (int s = 0; s < slow.size(); s += 2)
          if (r.t_open > slow[s] - 20000 && r.t_open < slow[s+1] + 30000) near_slow = 1'b1;
        if (near_slow) r.allowed |= OK_QUEUE_FULL;
        if (r.allowed & OK_DETECTED) r.allowed |= OK_LLR_SPACE;
      end
    end
    fork
      host_phases(slow);
    join_none
    // Ring full seen only in the stretches
    env.wait_time(slow[0] - 1000);
    env.apb.rd(REG_IRQ_STATUS, v);
    if (rec_slot_max_used < env.rec_ring_size - 1 && v[1])
      env.error($sformatf("IRQ_STATUS.REC_RING_FULL set with at most %0d of %0d slots used", rec_slot_max_used,
                          env.rec_ring_size));
    env.wait_time(slow[1] + 200);
    env.apb.rd(REG_IRQ_STATUS, v);
    if (rec_slot_max_used == env.rec_ring_size - 1) env.sb.hit("record_ring_full");
    if (!v[1]) env.error("IRQ_STATUS.REC_RING_FULL not set after the record ring filled");
    env.stop_at_frame(3);
    env.wait_idle();
    check_epoch(0);
    check_llr_space(0);
    $display("record slots used at most %0d of %0d; %0d LLR beats checked; moving REC_RD writes meeting record writes %0d, moving LLR_RD writes meeting LLR beats of their carrier %0d",
             rec_slot_max_used, env.rec_ring_size, llr_beats_checked, moving_rec_races, moving_llr_races);
    repeat (moving_rec_races) env.sb.hit("ring_pointer_race_rec_rd");
    repeat (moving_llr_races) env.sb.hit("ring_pointer_race_llr_rd");
    if (llr_beats_checked == 0) env.error("no LLR beat checked against the ring pointers");
  endtask

  // ---------------------------------------------------------------------------
  // AN ACCESS IN THE FIRST CLOCK AFTER EACH RESET
  // ---------------------------------------------------------------------------
  // The monitor stops, and its last service ends
  task automatic quiet_bus();
    int quiet = 0;
    env.mon.enabled = 1'b0;
    while (quiet < 16) begin
      @(negedge env.top.clk);
      quiet = env.apb.busy ? 0 : quiet + 1;
    end
  endtask

  // Reset while a write burst is in flight, the memory's channels with it,
  // and one access in the first clock after the reset ends
  task automatic traffic_reset(bit write, int addr, int unsigned data, output int unsigned rdata,
                               output longint t_done);
    bit slverr;
    int waited = 0;
    int cycles;
    quiet_bus();
    while (!(env.mem.outstanding > 0 && env.axi.wvalid === 1'b1 && env.axi.wlast !== 1'b1) && waited < 100000) begin
      @(posedge env.top.clk);
      waited++;
    end
    if (!$value$plusargs("reset_cycles=%d", cycles)) cycles = $urandom_range(6, 1);
    if (waited >= 100000) env.error("no write burst in flight to reset into");
    $display("reset at %0d for %0d clocks with %0d writes outstanding", env.top.now, cycles, env.mem.outstanding);
    env.reset(cycles, 1'b1);
    env.apb.access(write, addr, data, write ? 4'hf : 4'h0, rdata, slverr, t_done, 1'b0);
    if (slverr) env.error($sformatf("PSLVERR on the access to 0x%04x in the first clock after reset", addr));
    if ((addr < REG_CARRIER_CFG) ? t_done != 1 : t_done > 9)
      env.error($sformatf("access to 0x%04x in the first clock after reset done at %0d", addr, t_done));
  endtask

  // Registers at their reset values after a reset in traffic
  task automatic check_reset_state();
    int unsigned v;
    check_reg(REG_STATUS, 32'h1, "STATUS after reset");
    check_reg(REG_CTRL, 0, "CTRL after reset");
    check_reg(REG_SF_COUNT, 0, "SF_COUNT after reset");
    check_reg(REG_REC_WR, 0, "REC_WR after reset");
    check_reg(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
    check_reg(REG_CNT_DETECTED, 0, "CNT_DETECTED after reset");
    check_reg(REG_CARRIER_ACTIVE, 0, "CARRIER_ACTIVE after reset");
    for (int c = 0; c < 16; c += 5) check_reg(REG_LLR + 16 * c + 12, 0, "LLR_WR after reset");
    if (env.top.irq !== 1'b0) env.error("o_irq high after reset");
  endtask

  task automatic reset_access();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    int unsigned v;
    bit slverr;
    longint t;
    string what[$] = '{"read STATUS", "write a plan word", "write a settings word", "write IRQ_ENABLE",
                       "read REC_WR", "write LLR_RD", "read TIME_LO", "write a UW word"};
    k.periods = '{20.0, 32.0, 64.0};
    k.len_min = 256;
    k.len_max = 1024;
    k.max_bursts = 4;
    env.mem.aw_stall = 40;
    env.mem.w_stall = 40;
    env.mem.b_stall = 40;
    require('{"apb_first_clock_after_power_on", "apb_first_clock_after_traffic_reset"});

    // Power-on reset, TIME_LO read in the first clock
    env.reset(8, 1'b1);
    env.apb.access(1'b0, REG_TIME_LO, 0, 4'h0, v, slverr, t, 1'b0);
    if (slverr || t != 1 || v > 1)
      env.error($sformatf("TIME_LO read in the first clock after power-on: %0d, PSLVERR %0d, done at %0d", v,
                          slverr, t));
    else env.sb.hit("apb_first_clock_after_power_on");
    check_reg(REG_TIME_HI, 0, "TIME_HI after power-on");
    check_reset_state();
    g = new(k, env.sf_len);
    b = g.make(env.uw);

    foreach (what[i]) begin
      int unsigned data = $urandom();
      int unsigned expect_value;
      env.program_common();
      env.start_plan(b, 1);
      env.wait_time(env.t_sf(0) + $urandom_range(40000, 4000));
      case (i)
        0: begin
          traffic_reset(1'b0, REG_STATUS, 0, v, t);
          if (v != 1) env.error($sformatf("STATUS 0x%0x in the first clock after reset", v));
        end
        1: begin
          expect_value = data;
          traffic_reset(1'b1, REG_PLAN + 8 * 300, data, v, t);
          check_reg(REG_PLAN + 8 * 300, expect_value, "plan word written in the first clock after reset");
        end
        2: begin
          expect_value = data;
          traffic_reset(1'b1, REG_CARRIER_CFG + 32 * 4 + 4, data, v, t);
          check_reg(REG_CARRIER_CFG + 32 * 4 + 4, expect_value, "settings word written in the first clock");
        end
        3: begin
          traffic_reset(1'b1, REG_IRQ_ENABLE, data, v, t);
          check_reg(REG_IRQ_ENABLE, data & 32'h3ff, "IRQ_ENABLE written in the first clock");
        end
        4: begin
          traffic_reset(1'b0, REG_REC_WR, 0, v, t);
          if (v != 0) env.error($sformatf("REC_WR %0d in the first clock after reset", v));
        end
        5: begin
          traffic_reset(1'b1, REG_LLR + 16 * 7 + 8, data & 32'h00ff_fff8, v, t);
          check_reg(REG_LLR + 16 * 7 + 8, data & 32'h00ff_fff8, "LLR_RD written in the first clock");
        end
        6: begin
          traffic_reset(1'b0, REG_TIME_LO, 0, v, t);
          if (v > 1) env.error($sformatf("TIME_LO %0d in the first clock after reset", v));
        end
        default: begin
          traffic_reset(1'b1, REG_UW + 32 * 6 + 8, data, v, t);
          check_reg(REG_UW + 32 * 6 + 8, data, "UW word written in the first clock");
        end
      endcase
      $display("reset %0d: %s in the first clock, done at %0d", i, what[i], t);
      check_reset_state();
      env.sb.hit("apb_first_clock_after_traffic_reset");
    end

    // The UW word and the window words are programmed again by the run
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    plain_run(k, 1);
  endtask

  // ---------------------------------------------------------------------------
  // REGISTER WIDTHS, STROBES ON WO, W1C AND WC, STROBES AND SWITCHES WHILE
  // RUN IS CLEAR
  // ---------------------------------------------------------------------------
  // An access whose setup phase is in clock w + gap, where w is the access
  // phase of the access that has just returned
  task automatic access_after(int gap, bit write, int addr, int unsigned data, bit [3:0] strb,
                              output int unsigned rdata, output bit slverr, output longint t_done);
    longint w = env.top.now - 1;
    repeat (gap - 1) @(negedge env.top.clk);
    env.apb.access(write, addr, data, strb, rdata, slverr, t_done, 1'b0);
    if (addr < REG_CARRIER_CFG && t_done != w + gap + 1)
      env.error($sformatf("access to 0x%04x timed at %0d, meant %0d", addr, t_done, w + gap + 1));
  endtask

  task automatic status_at(int gap, bit pending, int bank, string what);
    int unsigned v;
    bit slverr;
    longint t;
    access_after(gap, 1'b0, REG_STATUS, 0, 4'h0, v, slverr, t);
    if (v[2] != pending || v[1] != bank)
      env.error($sformatf("%s: STATUS 0x%0x in a read set up at w + %0d, expected SWITCH_PENDING %0d and BANK %0d",
                          what, v, gap, pending, bank));
  endtask

  // The switch made by a request, or by a RUN clear, that ended in clock w
  task automatic switched(int new_bank);
    env.shadow_bank = new_bank ^ 1;
  endtask

  // Every bit of SF_LEN and SF_DELAY, and the alignment bits of the ring
  // registers
  task automatic register_widths();
    int addr[$] = '{REG_SF_LEN, REG_SF_DELAY, REG_REC_BASE, REG_LLR + 16 * 2, REG_LLR + 16 * 2 + 4,
                    REG_LLR + 16 * 2 + 8, REG_LLR + 16 * 13, REG_LLR + 16 * 13 + 4, REG_LLR + 16 * 13 + 8};
    int unsigned mask[$] = '{32'hffff_ffff, 32'hffff_ffff, 32'hffff_ffe0, 32'hffff_fff8, 32'h00ff_fff8,
                             32'h00ff_fff8, 32'hffff_fff8, 32'h00ff_fff8, 32'h00ff_fff8};
    bit slverr;
    foreach (addr[i]) begin
      int unsigned value = 0;
      env.apb.wr(addr[i], 0);
      for (int s = 0; s < 16; s++) begin
        int unsigned data = $urandom() | 32'h8000_0007;
        strobe_write(addr[i], data, 4'(s), slverr);
        if (slverr) env.error($sformatf("PSLVERR on a strobed write to 0x%04x", addr[i]));
        value = merge(value, data, 4'(s)) & mask[i];
        check_reg(addr[i], value, $sformatf("register width, strobes %04b", s));
      end
      env.apb.wr(addr[i], 32'hffff_ffff);
      check_reg(addr[i], mask[i], "register width, all ones");
    end
    env.apb.wr(REG_SF_LEN, 32'h0001_0000);
    env.apb.wr(REG_SF_DELAY, 32'h0000_4000);
    env.sb.hit("reg_widths_and_alignment");
  endtask

  // PLAN_SWITCH takes bit 0 only with the strobe of byte 0 and reads 0. With
  // RUN clear a switch is pending in clocks w + 1 and w + 2 and done in w + 3.
  task automatic switch_while_stopped();
    int unsigned v;
    bit slverr;
    longint t;
    int bank = env.shadow_bank ^ 1;
    int x = REG_PLAN + 8 * 1000;
    int unsigned word_a = 32'h1357_9bdf;
    int unsigned word_b = 32'h2468_ace0;
    quiet_bus();
    check_reg(REG_STATUS, 32'h1 | (bank << 1), "STATUS before the requests");

    // No request without the strobe of byte 0 or without bit 0
    strobe_write(REG_PLAN_SWITCH, 32'hffff_ffff, 4'b1110, slverr);
    strobe_write(REG_PLAN_SWITCH, 32'hffff_fffe, 4'b1111, slverr);
    strobe_write(REG_PLAN_SWITCH, 32'h1, 4'b0000, slverr);
    env.clocks(8);
    check_reg(REG_STATUS, 32'h1 | (bank << 1), "STATUS after PLAN_SWITCH writes without bit 0 taken");
    check_reg(REG_PLAN_SWITCH, 0, "PLAN_SWITCH read");

    // Requests with bit 0 taken, pending for two clocks
    env.apb.wr(REG_IRQ_STATUS, 32'h3ff);
    env.apb.wr(x, word_a);
    strobe_write(REG_PLAN_SWITCH, 32'h0000_0001, 4'b0001, slverr);
    status_at(1, 1'b1, bank, "switch with RUN clear");
    status_at(1, 1'b0, bank ^ 1, "switch with RUN clear");
    bank ^= 1;
    check_reg(REG_PLAN_SWITCH, 0, "PLAN_SWITCH read");
    env.apb.rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_PLAN_SWITCHED]) env.error("IRQ_STATUS.PLAN_SWITCHED not set by a switch with RUN clear");

    env.apb.wr(REG_PLAN_SWITCH, 32'hffff_ffff);
    status_at(2, 1'b1, bank, "switch with RUN clear, read at w + 2");
    status_at(1, 1'b0, bank ^ 1, "switch with RUN clear, read at w + 4");
    bank ^= 1;

    // Window writes refused at w + 1 and w + 2, taken at w + 3
    env.apb.wr(REG_PLAN_SWITCH, 1);
    access_after(1, 1'b1, x, word_b, 4'hf, v, slverr, t);
    if (!slverr) env.error("plan write set up at w + 1 of a switch request without PSLVERR");
    bank ^= 1;
    env.apb.wr(REG_PLAN_SWITCH, 1);
    access_after(2, 1'b1, x, word_b, 4'hf, v, slverr, t);
    if (!slverr) env.error("plan write set up at w + 2 of a switch request without PSLVERR");
    bank ^= 1;
    // The shadow is the bank written with word_a again
    check_reg(x, word_a, "plan word after refused writes");
    env.apb.wr(REG_PLAN_SWITCH, 1);
    access_after(3, 1'b1, x, word_b, 4'hf, v, slverr, t);
    // +expect_w3_refused is a deliberate test bug that turns this expectation
    // around, so make known-check sees one new error in a listed test
    if ($test$plusargs("expect_w3_refused")) begin
      if (!slverr) env.error("plan write set up at w + 3 of a switch request taken");
    end else if (slverr) env.error("plan write set up at w + 3 of a switch request refused");
    bank ^= 1;
    check_reg(x, word_b, "plan word written at w + 3");
    env.apb.wr(REG_PLAN_SWITCH, 1);
    env.clocks(4);
    bank ^= 1;
    check_reg(x, word_a, "plan word of the other bank");
    check_reg(REG_STATUS, 32'h1 | (bank << 1), "STATUS after the switches");
    switched(bank);
    env.sb.hit("switch_with_run_clear");
  endtask

  // IRQ_STATUS bits clear only where 1 is written with its byte strobe, and
  // counters clear with any write. POWER_READY is left out, because the
  // front end raises it without traffic.
  task automatic strobes_w1c_wc(int detected, int missed, int dropped);
    int unsigned v;
    int unsigned w;
    int unsigned keep = 32'h3bf;
    bit slverr;
    env.apb.rd(REG_IRQ_STATUS, v);
    v &= keep;
    if (!v[IRQ_DETECTED] || !v[IRQ_REC_WRITTEN] || !v[IRQ_MISSED] || !v[IRQ_DROPPED])
      env.error($sformatf("IRQ_STATUS 0x%0x after a run with every outcome", v));
    strobe_write(REG_IRQ_STATUS, 32'h3ff, 4'b0000, slverr);
    check_reg_masked(REG_IRQ_STATUS, v, keep, "IRQ_STATUS after a W1C write without strobes");
    strobe_write(REG_IRQ_STATUS, 32'h0000_fc00, 4'b1111, slverr);
    check_reg_masked(REG_IRQ_STATUS, v, keep, "IRQ_STATUS after a W1C write of reserved bits");
    strobe_write(REG_IRQ_STATUS, 32'hffff_fdff, 4'b1100, slverr);
    check_reg_masked(REG_IRQ_STATUS, v, keep, "IRQ_STATUS after a W1C write to bytes 2 and 3");
    strobe_write(REG_IRQ_STATUS, 32'h0000_0100, 4'b0011, slverr);
    w = v & ~32'h100;
    check_reg_masked(REG_IRQ_STATUS, w, keep, "IRQ_STATUS after clearing MISSED alone");
    strobe_write(REG_IRQ_STATUS, 32'h0000_03ff, 4'b0010, slverr);
    w &= ~32'h300;
    check_reg_masked(REG_IRQ_STATUS, w, keep, "IRQ_STATUS after clearing byte 1");
    strobe_write(REG_IRQ_STATUS, 32'hffff_ffef, 4'b0001, slverr);
    w &= ~32'h0ef;
    check_reg_masked(REG_IRQ_STATUS, w, keep, "IRQ_STATUS after clearing byte 0 but DROPPED");
    if (env.top.irq !== 1'b1) env.error("o_irq low with DROPPED set and enabled");
    strobe_write(REG_IRQ_ENABLE, 32'h0000_0000, 4'b0001, slverr);
    env.clocks(2);
    if (env.top.irq !== 1'b0) env.error("o_irq high with DROPPED disabled");
    env.apb.wr(REG_IRQ_ENABLE, 32'h3bf);
    strobe_write(REG_IRQ_STATUS, 32'h0000_0010, 4'b0001, slverr);
    check_reg_masked(REG_IRQ_STATUS, 0, keep, "IRQ_STATUS after the last W1C write");
    env.clocks(2);
    if (env.top.irq !== 1'b0) env.error("o_irq high with every enabled status bit clear");
    env.apb.wr(REG_IRQ_ENABLE, 32'h3ff);

    // Counters
    check_reg(REG_CNT_DETECTED, detected, "CNT_DETECTED against the records");
    check_reg(REG_CNT_MISSED, missed, "CNT_MISSED against the records");
    check_reg(REG_CNT_DROPPED, dropped, "CNT_DROPPED against the records");
    strobe_write(REG_CNT_DETECTED, $urandom(), 4'b0000, slverr);
    strobe_write(REG_CNT_MISSED, 0, 4'b0100, slverr);
    strobe_write(REG_CNT_DROPPED, 32'hffff_ffff, 4'b1111, slverr);
    check_reg(REG_CNT_DETECTED, 0, "CNT_DETECTED after a write without strobes");
    check_reg(REG_CNT_MISSED, 0, "CNT_MISSED after a write of byte 2");
    check_reg(REG_CNT_DROPPED, 0, "CNT_DROPPED after a write of all ones");
    if (detected > 0 && missed > 0 && dropped > 0) env.sb.hit("strobes_w1c_wc");
  endtask

  task automatic check_reg_masked(int addr, int unsigned expected, int unsigned mask, string what);
    int unsigned v;
    env.apb.rd(addr, v);
    if ((v & mask) != (expected & mask))
      env.error($sformatf("%s: 0x%04x reads 0x%08x, expected 0x%08x under mask 0x%08x", what, addr, v,
                          expected, mask));
  endtask

  task automatic strobe_pulse();
    @(negedge env.top.clk);
    env.top.sf_strobe = 1'b1;
    @(negedge env.top.clk);
    env.top.sf_strobe = 1'b0;
  endtask

  // A CTRL write with a one-clock strobe pulse in clock w + offset
  task automatic ctrl_with_strobe(int unsigned ctrl, int offset, output longint t_done);
    virtual sd_tb_apb_if vif = env.apb.vif;
    env.apb.acquire();
    @(negedge env.top.clk);
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = 1'b1;
    vif.paddr = 16'(REG_CTRL);
    vif.pwdata = ctrl;
    vif.pstrb = 4'hf;
    @(negedge env.top.clk);
    vif.penable = 1'b1;
    if (offset == 0) env.top.sf_strobe = 1'b1;
    @(posedge env.top.clk);
    if (vif.pready !== 1'b1 || vif.pslverr === 1'b1) env.error("CTRL write with wait states or PSLVERR");
    t_done = env.top.now;
    @(negedge env.top.clk);
    env.apb.idle();
    env.top.sf_strobe = (offset == 1);
    @(negedge env.top.clk);
    env.top.sf_strobe = 1'b0;
    env.apb.release_bus();
  endtask

  // Internal mode: alignment bits in the LLR ring bases, strobes ignored, RUN
  // cleared with a switch pending, strobed W1C and WC writes
  task automatic internal_run(plan_knobs k);
    plan_gen g = new(k, env.sf_len);
    plan_bank b = g.make(env.uw);
    int unsigned v;
    bit slverr;
    longint t;
    int d;
    int m;
    int x;
    int bank;
    // The port checker follows REC_BASE as written, so only the LLR bases
    // carry alignment bits here
    env.program_common();
    for (int c = 0; c < 16; c++) env.apb.wr(REG_LLR + 16 * c, LLR_BASE_ADDR + c * LLR_STRIDE + 7);
    env.start_plan(b, 2);
    bank = env.shadow_bank ^ 1;
    // Strobes in internal mode are ignored and not counted
    repeat (6) begin
      env.clocks($urandom_range(20000, 3000));
      strobe_pulse();
    end

    // A switch pending at the start of superframe 2, then RUN cleared
    env.wait_time(env.t_sf(2) + 16);
    quiet_bus();
    env.apb.wr(REG_PLAN_SWITCH, 1);
    status_at(1, 1'b1, bank, "switch pending while running");
    access_after(1, 1'b1, REG_CTRL, 0, 4'hf, v, slverr, t);
    status_at(1, 1'b1, bank, "RUN cleared with a switch pending");
    status_at(1, 1'b0, bank ^ 1, "RUN cleared with a switch pending");
    if (t >= env.t_sf(2) + OPEN_QUIET - 64) env.error($sformatf("RUN cleared late, at %0d", t));
    switched(bank ^ 1);
    env.apb.rd(REG_IRQ_STATUS, v);
    if (!v[IRQ_PLAN_SWITCHED]) env.error("IRQ_STATUS.PLAN_SWITCHED not set by the switch at the RUN clear");
    env.sb.hit("switch_at_run_clear");
    env.mon.enabled = 1'b1;
    env.wait_idle();
    env.sb.final_check(1'b1);
    check_reg(REG_CNT_PLAN_ERROR, env.pred.plan_errors, "CNT_PLAN_ERROR after strobes in internal mode");
    env.record_counts(0, d, m, x);
    strobes_w1c_wc(d, m, x);
  endtask

  // External mode: strobes while RUN is clear and in the clock of the CTRL
  // write are ignored, the one in clock w + 1 announces superframe 0
  task automatic external_run(plan_knobs k);
    plan_gen g = new(k, env.sf_len);
    plan_bank b = g.make(env.uw);
    int delay = 20000;
    longint t;
    longint t_start[4];
    int unsigned v;
    int first = env.mon.items.size();
    env.program_common();
    env.apb.wr(REG_SF_DELAY, delay);
    env.apb.wr(REG_CTRL, 32'h2);
    repeat (3) begin
      env.clocks($urandom_range(2000, 100));
      strobe_pulse();
    end
    env.write_bank(b);
    env.request_switch();
    env.clocks(8);

    // Strobe in clock w only: nothing starts
    ctrl_with_strobe(32'h3, 0, t);
    env.mon.enabled = 1'b1;
    env.clocks(delay + 4000);
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 32'h00ff_ffff) env.error($sformatf("SF_COUNT 0x%0x after a strobe in the clock of the RUN write", v));
    env.apb.rd(REG_STATUS, v);
    if (v[3]) env.error("STATUS.RUNNING set after a strobe in the clock of the RUN write");
    env.apb.wr(REG_CTRL, 32'h2);
    env.clocks(16);

    // Strobe in clock w + 1 announces superframe 0
    ctrl_with_strobe(32'h3, 1, t);
    // Same reference as top_ext_strobe: a pulse from strobe_at(T) starts its
    // superframe at T + SF_DELAY, and this pulse is the one of strobe_at(w)
    env.t_run = t + 1;
    t_start[0] = t + delay;
    for (int n = 1; n < 4; n++) t_start[n] = t_start[n-1] + env.sf_len;
    env.t_sf0 = t_start[0];
    env.frames_planned = 3;
    for (int n = 0; n < 3; n++) env.pred.add_frame(n, real'(t_start[n]), env.sf_len, b, env.shadow_bank);
    env.shadow_bank ^= 1;
    env.pred.schedule();
    fork
      for (int n = 1; n < 4; n++) strobe_at(t_start[n] - delay);
    join_none
    env.wait_time(t_start[1] + 64);
    env.apb.rd(REG_SF_COUNT, v);
    if (v != 1) env.error($sformatf("SF_COUNT %0d in superframe 1", v));
    env.stop_at_frame(3);
    // Strobes after the clear are ignored and not counted
    repeat (2) begin
      env.clocks($urandom_range(300, 2));
      strobe_pulse();
    end
    env.wait_idle();
    check_epoch(first);
    check_reg(REG_CNT_PLAN_ERROR, env.pred.plan_errors, "CNT_PLAN_ERROR after strobes with RUN clear");
    env.sb.hit("strobes_with_run_clear");
  endtask

  task automatic reg_rules();
    plan_knobs k = all_carriers();
    k.periods = '{20.0, 32.0, 64.0};
    k.len_min = 96;
    k.len_max = 256;
    k.max_bursts = 5;
    k.no_signal_percent = 15;
    k.payload_rule_percent = 10;
    k.llr6_random = 1'b1;
    env.mem.aw_stall = 20;
    env.mem.w_stall = 20;
    env.mem.b_stall = 20;
    require('{"reg_widths_and_alignment", "switch_with_run_clear", "switch_at_run_clear", "strobes_w1c_wc",
              "strobes_with_run_clear"});
    env.reset(8, 1'b1);
    register_widths();
    switch_while_stopped();
    internal_run(k);
    env.reset(8, 1'b1);
    external_run(k);
  endtask
