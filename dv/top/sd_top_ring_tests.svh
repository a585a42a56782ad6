  // ---------------------------------------------------------------------------
  // RINGS MOVED OR RESIZED
  // ---------------------------------------------------------------------------
  // doc/interface.rst, Memory and Ordering and races. An LLR offset or a
  // record index at or beyond its ring's size counts as 0, so after a size
  // written at or below the write pointer the next allocation or record goes
  // to offset or index 0. A ring moved or resized while the block is idle,
  // with its read pointer written to the write pointer (or 0 where that is at
  // or beyond the new size), is empty and holds every later allocation and
  // record. Written while the block runs, the ring applies to the LLRs and
  // records of every burst that opens after the write; those of bursts in
  // flight are placed by the old registers, the new ones or a mix of the two
  // and can land outside both rings, and the pointers and RING_NEXT count
  // them as placed.
  localparam int IRQ_REC_RING_FULL = 1;

  // ---------------------------------------------------------------------------
  // PLACEMENT WATCH AT THE PORTS
  // ---------------------------------------------------------------------------
  // Rings as written at the APB port, in effect from the clock after the
  // access phase, with the ring before the last change kept (writes within
  // 64 clocks of each other count as one change)
  int unsigned rw_rec_base;
  int rw_rec_size;
  int unsigned rw_rec_base_old;
  int rw_rec_size_old;
  longint rw_rec_changed = -1000;
  int rw_rec_rd;
  int unsigned rw_llr_base[16];
  int rw_llr_size[16];
  int unsigned rw_llr_base_old[16];
  int rw_llr_size_old[16];
  longint rw_llr_changed[16];
  // Records (carrier * 65536 + seq) that may have been selected before a
  // write to REC_BASE or REC_SIZE, and so may lie in either ring
  bit rw_rec_loose[int];
  // Records of bursts in flight at a change of their carrier's LLR ring, and
  // how many of them each carrier has not written yet: until then, the
  // carrier's LLR writes are not checked as they happen (they can land
  // outside both rings), but logged for rw_llr_exact
  bit rw_llr_loose[int];
  int rw_llr_loose_left[16];
  // Beat addresses of each logged carrier's LLR writes in the order of their
  // AWs, from the change of its ring on
  bit rw_llr_logging[16];
  int unsigned rw_llr_log[16][$];
  int rw_rec_next;  // index after the last record written
  int rw_rec_written;
  int rw_rec_max_held;  // most records written and not read back at once
  longint rw_llr_beats;
  int rw_errors;
  // Spans in which the record ring was full (until -1 while it still is)
  longint rw_full_from[$];
  longint rw_full_until[$];
  bit rw_full;
  // Queue each acknowledged record for the monitor (rec_monitor.by_address)
  bit rw_by_address;

  function void rw_error(string msg);
    rw_errors++;
    env.error(msg);
  endfunction

  function bit rw_in(int unsigned addr, int unsigned base, longint bytes);
    return longint'(addr) >= longint'(base) && longint'(addr) < longint'(base) + bytes;
  endfunction

  function int rw_norm(int index, int size);
    return (index >= size) ? 0 : index;
  endfunction

  function int rw_held();
    if (rw_rec_size == 0) return 0;
    return ring_mod(rw_norm(rw_rec_next, rw_rec_size) - rw_norm(rw_rec_rd, rw_rec_size), rw_rec_size);
  endfunction

  function void rw_full_update();
    int held = rw_held();
    bit full = rw_rec_size > 1 && held == rw_rec_size - 1;
    if (held > rw_rec_max_held) rw_rec_max_held = held;
    if (full && !rw_full) begin
      rw_full_from.push_back(env.top.now);
      rw_full_until.push_back(-1);
    end
    if (!full && rw_full) rw_full_until[$] = env.top.now;
    rw_full = full;
  endfunction

  // The record ring was full at some time in [t0, t1]
  function bit rw_full_between(longint t0, longint t1);
    foreach (rw_full_from[i])
      if (rw_full_from[i] <= t1 && (rw_full_until[i] < 0 || rw_full_until[i] >= t0)) return 1'b1;
    return 1'b0;
  endfunction

  function void rw_clear();
    rw_rec_base = 0;
    rw_rec_size = 0;
    rw_rec_base_old = 0;
    rw_rec_size_old = 0;
    rw_rec_rd = 0;
    rw_rec_next = 0;
    rw_full = 1'b0;
    for (int c = 0; c < 16; c++) begin
      rw_llr_base[c] = 0;
      rw_llr_size[c] = 0;
      rw_llr_base_old[c] = 0;
      rw_llr_size_old[c] = 0;
      rw_llr_changed[c] = -1000;
    end
  endfunction

  // APB writes to the ring registers, taken in the clock of their access
  // phase after that clock's AXI handshakes
  function void rw_apb_write(int addr, int unsigned data, bit [3:0] strb);
    if (addr == REG_REC_BASE || addr == REG_REC_SIZE) begin
      int unsigned base = (addr == REG_REC_BASE) ? merge(rw_rec_base, data, strb) & 32'hffff_ffe0 : rw_rec_base;
      int size = (addr == REG_REC_SIZE) ? int'(merge(rw_rec_size, data, strb) & 32'hffff) : rw_rec_size;
      if (base != rw_rec_base || size != rw_rec_size) begin
        if (env.top.now - rw_rec_changed > 64) begin
          rw_rec_base_old = rw_rec_base;
          rw_rec_size_old = rw_rec_size;
        end
        rw_rec_changed = env.top.now;
        rw_rec_base = base;
        rw_rec_size = size;
        rw_full_update();
      end
    end else if (addr == REG_REC_RD) begin
      rw_rec_rd = merge(rw_rec_rd, data, strb) & 32'hffff;
      rw_full_update();
    end else if (addr >= REG_LLR && addr < REG_LLR + 256 && addr[3:0] inside {4'h0, 4'h4}) begin
      int c = (addr - REG_LLR) / 16;
      int unsigned base = (addr[3:0] == 4'h0) ? merge(rw_llr_base[c], data, strb) & 32'hffff_fff8 : rw_llr_base[c];
      int size = (addr[3:0] == 4'h4) ? int'(merge(rw_llr_size[c], data, strb) & 32'h00ff_fff8) : rw_llr_size[c];
      if (base != rw_llr_base[c] || size != rw_llr_size[c]) begin
        if (env.top.now - rw_llr_changed[c] > 64) begin
          rw_llr_base_old[c] = rw_llr_base[c];
          rw_llr_size_old[c] = rw_llr_size[c];
        end
        rw_llr_changed[c] = env.top.now;
        rw_llr_base[c] = base;
        rw_llr_size[c] = size;
      end
    end
  endfunction

  // Every LLR beat lies in its carrier's ring as written, unless records of
  // bursts in flight at the ring's last change are still to come
  function void rw_llr_burst(int unsigned addr, int len);
    int c = (addr - LLR_BASE_ADDR) / LLR_STRIDE;
    for (int i = 0; i <= len; i++) begin
      int unsigned a = addr + 8 * i;
      if (rw_llr_logging[c]) rw_llr_log[c].push_back(a);
      if (rw_llr_loose_left[c] == 0 && !rw_in(a, rw_llr_base[c], rw_llr_size[c])) begin
        rw_error($sformatf(
                 "LLR write of carrier %0d at 0x%08x (AWADDR 0x%08x, AWLEN %0d) in clock %0d outside its ring at 0x%08x of %0d bytes",
                 c, a, addr, len, env.top.now, rw_llr_base[c], rw_llr_size[c]));
        break;
      end
    end
    rw_llr_beats += len + 1;
  endfunction

  // The LLR beats that carrier c wrote since rw_llr_logging was set end with
  // exactly the allocations of its detected bursts from seq first on, in the
  // ring at base of size bytes, each from its record's offset through its
  // allocation, wrapping at the end of the ring; the beats before them
  // (bursts in flight at the change) number loose_beats, which must be 0
  // unless may_loose is set
  function void rw_llr_exact(int c, int first, int unsigned base, int size, bit may_loose, string what);
    int unsigned want[$];
    int n_log = rw_llr_log[c].size();
    int skip;
    foreach (env.mon.items[i]) begin
      rec_item r = env.mon.items[i];
      if (r.carrier != c || r.seq < first || r.status != 0) continue;
      for (int k = 0; k < (r.llr_length + 7) / 8; k++) want.push_back(base + (r.llr_offset + 8 * k) % size);
    end
    skip = n_log - want.size();
    $display("%s: %0d LLR beats since the change, %0d of them in the allocations of later records, %0d before",
             what, n_log, want.size(), skip);
    if (skip < 0 || (skip > 0 && !may_loose)) begin
      rw_error($sformatf("%s: %0d LLR beats written since the change, the later records' allocations take %0d",
                         what, n_log, want.size()));
      return;
    end
    foreach (want[k]) begin
      if (rw_llr_log[c][skip+k] != want[k]) begin
        rw_error($sformatf("%s: LLR beat %0d of the later bursts written at 0x%08x, expected 0x%08x (ring at 0x%08x of %0d bytes)",
                           what, k, rw_llr_log[c][skip+k], want[k], base, size));
        return;
      end
    end
  endfunction

  // Word 0 of a record at addr, with the rings and REC_RD in effect when its
  // address was accepted. Returns the REC_RD value that frees its slot.
  function int rw_record(int unsigned addr, bit [63:0] w0, int unsigned base, int size,
                         int unsigned base_old, int size_old, int rd);
    int c = w0[19:16];
    int seq = w0[15:0];
    int key = c * 65536 + seq;
    bit loose = rw_rec_loose.exists(key);
    bit in_new = rw_in(addr, base, 32 * longint'(size));
    bit in_old = rw_in(addr, base_old, 32 * longint'(size_old));
    bit in_mix = rw_in(addr, base, 32 * longint'(size_old));  // the new base with an index in the old ring
    int slot = in_new ? int'((addr - base) / 32) : int'((addr - base_old) / 32);
    string what = $sformatf("record of carrier %0d seq %0d at 0x%08x in clock %0d", c, seq, addr, env.top.now);
    rw_rec_written++;
    if (rw_llr_loose.exists(key) && carrier_valid(c)) begin
      rw_llr_loose.delete(key);
      rw_llr_loose_left[c]--;
    end
    if (!loose) begin
      int want = rw_norm(rw_rec_next, size);
      if (!in_new)
        rw_error($sformatf("%s outside the record ring at 0x%08x of %0d records", what, base, size));
      else begin
        if (slot != want)
          rw_error($sformatf("%s: index %0d, expected %0d (REC_WR then %0d, ring of %0d)", what, slot,
                             want, rw_rec_next, size));
        if ((slot + 1) % size == rw_norm(rd, size))
          rw_error($sformatf("%s: index %0d written with REC_RD %0d in a ring of %0d, which was full",
                             what, slot, rd, size));
      end
    end else if (!in_new && !in_old && !in_mix)
      rw_error($sformatf("%s outside the record ring at 0x%08x of %0d, the one before at 0x%08x of %0d and their mix",
                         what, base, size, base_old, size_old));
    if (!in_new && !in_old && !in_mix) return rw_rec_next;
    if (!in_new && !in_old) slot = (addr - base) / 32;
    rw_rec_next = slot + 1;
    if (in_new) rw_full_update();
    return (slot + 1) % (in_new ? size : size_old);
  endfunction

  task automatic ring_watch();
    virtual sd_tb_apb_if apb = env.apb.vif;
    axi_aw aw_q[$];  // accepted bursts whose beats are not all paired
    int unsigned aw_base[$];  // record rings and REC_RD at each AW
    int aw_size[$];
    int unsigned aw_base_old[$];
    int aw_size_old[$];
    int aw_rd[$];
    int aw_tag[$];
    int b_tag[$];  // AWs in the order of their responses
    bit [63:0] w_q[$];
    int beat = 0;
    int tag = 0;
    int unsigned done_addr[$];  // records whose words are paired, waiting for their response
    int done_next[$];
    int done_tag[$];
    bit [63:0] done_w[$][4];
    int unsigned rec_addr;  // record being paired, its REC_RD value and words
    int rec_next;
    bit [63:0] rec_w[4];
    rw_clear();
    forever begin
      @(posedge env.top.clk);
      if (env.top.rst_n !== 1'b1) begin
        aw_q.delete();
        aw_base.delete();
        aw_size.delete();
        aw_base_old.delete();
        aw_size_old.delete();
        aw_rd.delete();
        aw_tag.delete();
        b_tag.delete();
        w_q.delete();
        done_addr.delete();
        done_next.delete();
        done_tag.delete();
        done_w.delete();
        beat = 0;
        rw_clear();
        continue;
      end
      if (env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1) begin
        axi_aw a = new();
        a.addr = env.axi.awaddr;
        a.len = env.axi.awlen;
        aw_q.push_back(a);
        aw_base.push_back(rw_rec_base);
        aw_size.push_back(rw_rec_size);
        aw_base_old.push_back(rw_rec_base_old);
        aw_size_old.push_back(rw_rec_size_old);
        aw_rd.push_back(rw_rec_rd);
        aw_tag.push_back(tag);
        b_tag.push_back(tag);
        tag++;
        if (a.addr >= LLR_BASE_ADDR && a.addr < LLR_BASE_ADDR + 16 * LLR_STRIDE) rw_llr_burst(a.addr, a.len);
        else if (!(a.addr >= REC_BASE_ADDR && a.addr < LLR_BASE_ADDR))
          rw_error($sformatf("AXI write at 0x%08x outside the record and LLR regions", a.addr));
      end
      if (env.axi.wvalid === 1'b1 && env.axi.wready === 1'b1) w_q.push_back(env.axi.wdata);
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        int unsigned addr = aw_q[0].addr + 8 * beat;
        bit [63:0] data = w_q.pop_front();
        // Records are taken from the bus, since a record in flight at a change
        // may be overwritten in memory before the host reads it
        if (addr >= REC_BASE_ADDR && addr < LLR_BASE_ADDR) begin
          if (addr[4:0] == 5'd0) begin
            rec_addr = addr;
            rec_next = rw_record(addr, data, aw_base[0], aw_size[0], aw_base_old[0], aw_size_old[0], aw_rd[0]);
          end
          rec_w[addr[4:3]] = data;
          if (addr[4:3] == 2'd3) begin
            done_addr.push_back(rec_addr);
            done_next.push_back(rec_next);
            done_tag.push_back(aw_tag[0]);
            done_w.push_back(rec_w);
          end
        end
        if (beat == aw_q[0].len) begin
          void'(aw_q.pop_front());
          void'(aw_base.pop_front());
          void'(aw_size.pop_front());
          void'(aw_base_old.pop_front());
          void'(aw_size_old.pop_front());
          void'(aw_rd.pop_front());
          void'(aw_tag.pop_front());
          beat = 0;
        end else beat++;
      end
      // The memory answers in the order of the addresses
      if (env.axi.bvalid === 1'b1 && env.axi.bready === 1'b1 && b_tag.size() > 0) begin
        int t = b_tag.pop_front();
        while (done_tag.size() > 0 && done_tag[0] == t) begin
          if (rw_by_address) begin
            env.mon.addr_q.push_back(done_addr[0]);
            env.mon.next_q.push_back(done_next[0]);
            env.mon.words_q.push_back(done_w[0]);
          end
          void'(done_addr.pop_front());
          void'(done_next.pop_front());
          void'(done_tag.pop_front());
          void'(done_w.pop_front());
        end
      end
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1 &&
          apb.pslverr !== 1'b1)
        rw_apb_write(int'(apb.paddr), apb.pwdata, apb.pstrb);
    end
  endtask

  // REC_RING_FULL is an event of a full ring: set only if the ring was full
  // since the bit was last cleared, at since. The bit is cleared after the
  // check; returns whether it was set.
  task automatic rec_full_flag(longint since, string what, output bit set, output longint cleared);
    int unsigned v;
    env.apb.rd(REG_IRQ_STATUS, v);
    set = v[IRQ_REC_RING_FULL];
    if (set && !rw_full_between(since - 16, env.top.now))
      env.error($sformatf("%s: IRQ_STATUS.REC_RING_FULL set, but the record ring was not full since clock %0d (at most %0d of %0d records held)",
                          what, since, rw_rec_max_held, rw_rec_size));
    env.apb.wr(REG_IRQ_STATUS, 32'h1 << IRQ_REC_RING_FULL);
    cleared = env.top.now;
  endtask

  // ---------------------------------------------------------------------------
  // FATES OF LATER BURSTS IN A SMALLER LLR RING
  // ---------------------------------------------------------------------------
  // An allocation fits when it leaves 8 bytes free beside the allocations
  // that software has not freed. The host frees a burst's space when it reads
  // the record, which comes after the LLR writes; a burst's allocation counts
  // as held at the UW start of a later burst (before its header) unless its
  // feed need ended LANE_DRAIN plus 2,048 clocks (the record, the host's poll
  // of 256 clocks and its APB accesses) before. A burst from index first_full
  // on surely fits when the ring holds it, 8 bytes and all of those, and
  // surely does not when it needs more than size - 8; anything between
  // depends on the host's timing. Earlier bursts that may be detected count
  // as allocations. Returns the number of bursts whose fit is not certain,
  // and in need the smallest ring in which every burst surely fits. With
  // apply set, the bursts that never fit are expected dropped for LLR space.
  function int ring_fates(int c, int first_full, int size, bit apply, output int need);
    int steps[$];
    real held_until[$];
    int ambiguous = 0;
    need = 64;
    foreach (env.pred.expected[c][i]) begin
      exp_record x = env.pred.expected[c][i];
      tx_burst b = env.pred.bursts[c][i];
      int step;
      if (b == null || !(x.allowed & OK_DETECTED)) continue;
      step = ((b.llr_bytes() + 7) / 8) * 8;
      if (i >= first_full) begin
        int held = 0;
        foreach (steps[j]) if (held_until[j] > b.t_s) held += steps[j];
        if (step + held + 8 > need) need = step + held + 8;
        if (step + 8 > size) begin
          if (apply) begin
            x.allowed = OK_LLR_SPACE;
            x.note = $sformatf("%0d bytes never fit a ring of %0d", step, size);
          end
          continue;
        end
        if (step + held + 8 > size) ambiguous++;
      end
      steps.push_back(step);
      held_until.push_back(b.need_end + LANE_DRAIN + 2048.0);
    end
    need = ((need + 7) / 8) * 8;
    return ambiguous;
  endfunction

  // A size below wr for carrier c's ring, near half of it, in which the fate
  // of every burst from first_full on is certain: one in which all of them
  // fit if there is one, else the largest one in which each either surely
  // fits or never does. 0 if there is none.
  function int cut_size(int c, int first_full, int unsigned wr);
    int need;
    int size = ((wr / 2) / 8) * 8;
    if (size < 64) size = 64;
    void'(ring_fates(c, first_full, 32'h00ff_fff8, 1'b0, need));
    if (need <= size) return size;
    if (need < wr) return need;
    for (int s = size; s >= 64; s -= 8) if (ring_fates(c, first_full, s, 1'b0, need) == 0) return s;
    return 0;
  endfunction

  // LLR_SIZE of carrier c cut below its LLR_WR now, bursts in flight
  task automatic cut_llr_running(int c, int first_full, output int size, output int unsigned wr);
    int need;
    env.apb.rd(REG_LLR + 16 * c + 12, wr);
    size = cut_size(c, first_full, wr);
    if (size == 0 || size >= int'(wr)) begin
      env.error($sformatf("carrier %0d: no LLR ring below LLR_WR %0d gives later bursts a certain fate", c, wr));
      if (size == 0) size = 64;
    end
    env.apb.wr(REG_LLR + 16 * c + 4, size);
    env.mon.llr_size[c] = size;
    env.sb.llr_size[c] = size;
    if (ring_fates(c, first_full, size, 1'b1, need) != 0)
      env.error($sformatf("carrier %0d: fates in a ring of %0d bytes not certain", c, size));
  endtask

  // First record index of carrier c whose burst opens after t
  function int first_after(int c, real t);
    foreach (env.pred.expected[c][i]) if (env.pred.expected[c][i].t_open > t) return i;
    return env.pred.expected[c].size();
  endfunction

  // Records of carrier c from index first on: the first allocation's offset,
  // wraps of the ring, and LLR_WR against the last RING_NEXT, below LLR_SIZE
  task automatic later_ring_check(int c, int first, int size, int first_offset, string what);
    int unsigned wr;
    int n = 0;
    int detected = 0;
    int dropped = 0;
    int wraps = 0;
    bit first_seen = 1'b0;
    bit allocated = 1'b0;
    foreach (env.mon.items[i]) begin
      rec_item r = env.mon.items[i];
      if (r.carrier != c || r.seq < first) continue;
      n++;
      if (r.status == 2 && r.reason == 4) dropped++;
      if (r.status != 0) continue;
      detected++;
      allocated = 1'b1;
      if (!first_seen && first_offset >= 0 && r.llr_offset != first_offset)
        env.error($sformatf("%s: first allocation after the change at offset %0d, expected %0d (%s)", what,
                            r.llr_offset, first_offset, r.describe()));
      first_seen = 1'b1;
      if (r.llr_offset + r.llr_length > size) wraps++;
    end
    env.apb.rd(REG_LLR + 16 * c + 12, wr);
    $display("%s: %0d later records, %0d detected, %0d dropped for LLR space, %0d wrap the ring of %0d bytes; LLR_WR %0d, last RING_NEXT %0d",
             what, n, detected, dropped, wraps, size, wr, env.sb.alloc[c]);
    if (allocated && (int'(wr) >= size || int'(wr) != env.sb.alloc[c]))
      env.error($sformatf("%s: LLR_WR %0d after the last allocation, ring of %0d bytes, last RING_NEXT %0d", what,
                          wr, size, env.sb.alloc[c]));
    if (wraps > 0) env.sb.hit("llr_ring_wrap_after_cut");
    if (n == 0) env.error($sformatf("%s: no record after the change", what));
  endtask

  // ---------------------------------------------------------------------------
  // LLR RINGS CUT WHILE IDLE
  // ---------------------------------------------------------------------------
  // Two superframes fill every carrier's 32 KB ring part way. With RUN clear
  // and STATUS.IDLE, every record read and every LLR_RD at its LLR_WR, three
  // carriers get new rings: one moved and cut below LLR_WR with LLR_RD
  // written 0, one cut below LLR_WR with LLR_RD left at the old LLR_WR
  // (beyond the size, so it counts as 0), and one cut to a size above its
  // LLR_WR with LLR_RD written LLR_WR. The cut rings are the smallest in
  // which every burst of the plan surely fits (ring_fates), so that they
  // wrap. The same plan then runs again: every burst must be detected and
  // checked in full, the first allocation at offset 0 (at LLR_WR for the
  // third), every LLR write inside the ring as written, RING_NEXT and LLR_WR
  // below LLR_SIZE, and the block idle at the end.
  task automatic llr_ring_cut_idle();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    int unsigned wr[16];
    int need[16];
    int n_first[16];
    int cut[3] = '{-1, -1, -1};
    int size[3];
    int first_offset[3];
    int unsigned base[3];
    string kind[3] = '{"moved, cut below LLR_WR, LLR_RD 0", "cut below LLR_WR, LLR_RD kept",
                       "cut above LLR_WR, LLR_RD at LLR_WR"};
    int unsigned v;
    k.periods = '{24.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.len_min = 128;
    k.len_max = 400;
    k.max_bursts = 6;
    k.b2b_percent = 40;
    k.load = 0.5;
    k.llr6_random = 1'b1;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"llr_size_cut_below_wr_idle", "llr_rd_kept_beyond_size_idle", "llr_size_cut_above_wr_idle",
              "llr_base_moved_idle", "llr_ring_wrap_after_cut"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    fork
      ring_watch();
    join_none
    env.program_common();
    env.start_plan(b, 2);
    env.stop_at_frame(2);
    finish_run();

    // The same plan runs again, so the first run's bursts give the fates
    for (int c = 0; c < 16; c++) begin
      n_first[c] = env.pred.expected[c].size();
      if (!carrier_valid(c)) continue;
      env.apb.rd(REG_LLR + 16 * c + 12, wr[c]);
      void'(ring_fates(c, 0, 32'h00ff_fff8, 1'b0, need[c]));
    end
    // The carriers with the most room below LLR_WR are cut below it, the next
    // one above it
    for (int j = 0; j < 3; j++) begin
      int best = -1;
      for (int c = 0; c < 16; c++) begin
        if (!carrier_valid(c) || c == cut[0] || c == cut[1] || n_first[c] < 4) continue;
        if (j < 2 && need[c] >= int'(wr[c])) continue;
        if (j == 2 && int'(wr[c]) + need[c] > 32768) continue;
        if (best < 0 || (j < 2 && int'(wr[c]) - need[c] > int'(wr[best]) - need[best]) ||
            (j == 2 && wr[c] > wr[best]))
          best = c;
      end
      if (best < 0) begin
        env.error($sformatf("no carrier of the plan suits the ring cut '%s'", kind[j]));
        return;
      end
      cut[j] = best;
    end

    // Every record read, RUN clear and the block idle
    env.apb.rd(REG_STATUS, v);
    if (!v[0] || v[3]) env.error($sformatf("STATUS 0x%0x before the rings change, expected IDLE and not RUNNING", v));
    foreach (cut[j]) begin
      int c = cut[j];
      int unsigned rd;
      env.apb.rd(REG_LLR + 16 * c + 8, rd);
      if (rd != wr[c]) env.error($sformatf("carrier %0d: LLR_RD %0d and LLR_WR %0d with every record read", c, rd, wr[c]));
      size[j] = (j < 2) ? need[c] : ((int'(wr[c]) + need[c] + 7) / 8) * 8;
      base[j] = LLR_BASE_ADDR + c * LLR_STRIDE + ((j == 0) ? 32'h8_0000 : 0);
      first_offset[j] = (j < 2) ? 0 : wr[c];
      rw_llr_logging[c] = 1'b1;
      if (j == 0) env.apb.wr(REG_LLR + 16 * c, base[j]);
      env.apb.wr(REG_LLR + 16 * c + 4, size[j]);
      env.apb.rd(REG_LLR + 16 * c + 12, v);
      if (j != 1) env.apb.wr(REG_LLR + 16 * c + 8, (int'(v) >= size[j]) ? 0 : v);
      env.apb.rd(REG_LLR + 16 * c + 8, rd);
      env.mon.llr_base[c] = base[j];
      env.mon.llr_size[c] = size[j];
      env.sb.llr_size[c] = size[j];
      $display("carrier %0d (%s): LLR_WR %0d, ring of %0d bytes at 0x%08x, LLR_RD %0d; bursts need %0d bytes",
               c, kind[j], wr[c], size[j], base[j], rd, need[c]);
      case (j)
        0: begin
          if (size[j] < int'(wr[c])) env.sb.hit("llr_size_cut_below_wr_idle");
          env.sb.hit("llr_base_moved_idle");
        end
        1: if (int'(rd) >= size[j]) env.sb.hit("llr_rd_kept_beyond_size_idle");
        default: if (size[j] > int'(wr[c]) && size[j] < env.llr_ring_size[c]) env.sb.hit("llr_size_cut_above_wr_idle");
      endcase
    end

    // The same plan again, with every later burst of the cut carriers checked in full
    env.start_plan(b, 2);
    foreach (cut[j]) begin
      int c = cut[j];
      int n;
      if (ring_fates(c, n_first[c], size[j], 1'b1, n) != 0)
        env.error($sformatf("carrier %0d: fates in the ring of %0d bytes not certain", c, size[j]));
      for (int i = n_first[c]; i < env.pred.expected[c].size(); i++)
        if (env.pred.expected[c][i].allowed != OK_DETECTED)
          env.error($sformatf("carrier %0d: %s, every burst must be detected", c, env.pred.expected[c][i].describe()));
    end
    env.stop_at_frame(2);
    finish_run();
    env.apb.rd(REG_STATUS, v);
    if (!v[0]) env.error($sformatf("STATUS 0x%0x at the end, IDLE expected", v));
    foreach (cut[j]) begin
      string what = $sformatf("carrier %0d (%s)", cut[j], kind[j]);
      later_ring_check(cut[j], n_first[cut[j]], size[j], first_offset[j], what);
      rw_llr_exact(cut[j], n_first[cut[j]], base[j], size[j], 1'b0, what);
    end
    $display("ring watch: %0d records and %0d LLR beats checked for placement, %0d errors", rw_rec_written,
             rw_llr_beats, rw_errors);
    if (rw_rec_written == 0 || rw_llr_beats == 0) env.error("ring watch saw no write");
  endtask

  // ---------------------------------------------------------------------------
  // RECORD RING CUT WHILE IDLE
  // ---------------------------------------------------------------------------
  // A plan of twelve bursts per superframe on six carriers fills a ring of 256
  // records to REC_WR = REC_RD = 12. With RUN clear and the block idle,
  // REC_SIZE is written 8 and REC_RD 0 (or, with rd_kept, REC_BASE moves and
  // REC_RD stays at 12, which counts as 0). The plan runs again for three
  // superframes, and the host stops reading for one superframe so that the
  // ring fills. Every record must be written at REC_BASE + 32 k with k < 8,
  // at the index after the previous one and never into a full ring, every
  // record must arrive in order with its outcome, REC_RING_FULL must be set
  // only when the ring was full, and set after it filled, and the block must
  // reach IDLE.
  task automatic rec_ring_cut_idle(bit rd_kept);
    plan_knobs k = new();
    plan_gen g;
    plan_bank b;
    int unsigned v;
    int unsigned wr;
    int new_size = 8;
    int unsigned new_base = rd_kept ? REC_BASE_ADDR + 32'h4000 : REC_BASE_ADDR;
    longint t_clear;
    longint t_stall;
    longint t_resume;
    int n_before;
    int later = 0;
    bit set;
    k.carriers = '{1, 3, 6, 10, 12, 14};
    k.periods = '{24.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.len_min = 128;
    k.len_max = 320;
    k.max_bursts = 2;
    k.load = 0.3;
    k.llr6_random = 1'b1;
    env.rec_ring_size = 256;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"rec_size_cut_below_wr_idle", "record_ring_wrap", "record_ring_full_after_cut",
              rd_kept ? "rec_rd_kept_beyond_size_idle" : "rec_rd_written_idle"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    fork
      ring_watch();
    join_none
    env.program_common();
    env.start_plan(b, 1);
    env.stop_at_frame(1);
    finish_run();
    n_before = env.mon.items.size();
    env.apb.rd(REG_REC_WR, wr);
    env.apb.rd(REG_REC_RD, v);
    $display("first run: %0d records, REC_WR %0d, REC_RD %0d", n_before, wr, v);
    if (wr != n_before || v != wr) env.error($sformatf("REC_WR %0d and REC_RD %0d after %0d records", wr, v, n_before));
    if (int'(wr) < new_size) env.error($sformatf("REC_WR %0d, not at or beyond the new size %0d", wr, new_size));

    // With RUN clear and the block idle, the ring gets its new size
    env.apb.rd(REG_STATUS, v);
    if (!v[0] || v[3]) env.error($sformatf("STATUS 0x%0x before the ring changes, expected IDLE and not RUNNING", v));
    quiet_bus();
    if (rd_kept) env.apb.wr(REG_REC_BASE, new_base);
    env.apb.wr(REG_REC_SIZE, new_size);
    if (!rd_kept) env.apb.wr(REG_REC_RD, (int'(wr) >= new_size) ? 0 : wr);
    check_reg(REG_REC_RD, (rd_kept || int'(wr) < new_size) ? wr : 0, "REC_RD after the ring changed");
    env.apb.rd(REG_REC_WR, v);
    $display("ring of %0d records at 0x%08x; REC_WR reads %0d, REC_RD %0d", new_size, new_base, v,
             (rd_kept || int'(wr) < new_size) ? wr : 0);
    if (int'(wr) >= new_size) env.sb.hit("rec_size_cut_below_wr_idle");
    env.sb.hit(rd_kept ? "rec_rd_kept_beyond_size_idle" : "rec_rd_written_idle");
    env.mon.rec_base = new_base;
    env.mon.rec_size = new_size;
    env.mon.rd_index = (int'(wr) >= new_size) ? 0 : wr;
    env.mon.stale_wr_ok = int'(wr) >= new_size;
    env.rec_ring_size = new_size;
    rw_rec_max_held = 0;
    rec_full_flag(0, "before the ring changed", set, t_clear);

    // The same plan for three superframes, the host away for one of them
    env.start_plan(b, 3);
    t_stall = env.t_sf(1) + 2000;
    t_resume = env.t_sf(2) + 2000;
    env.wait_time(t_stall);
    rec_full_flag(t_clear, "while the host reads", set, t_clear);
    quiet_bus();
    rw_rec_max_held = rw_held();
    env.wait_time(t_resume);
    $display("host away from %0d to %0d: at most %0d of %0d records held", t_stall, t_resume, rw_rec_max_held,
             new_size);
    rec_full_flag(t_clear, "after the host was away", set, t_clear);
    if (rw_rec_max_held == new_size - 1) begin
      env.sb.hit("record_ring_full_after_cut");
      if (!set) env.error("IRQ_STATUS.REC_RING_FULL not set after the record ring filled");
    end else env.error($sformatf("the ring did not fill while the host was away (%0d of %0d held)", rw_rec_max_held,
                                 new_size));
    env.mon.enabled = 1'b1;
    env.stop_at_frame(3);
    env.wait_idle();
    rec_full_flag(t_clear, "after the host came back", set, t_clear);
    finish_run();
    env.apb.rd(REG_STATUS, v);
    if (!v[0]) env.error($sformatf("STATUS 0x%0x at the end, IDLE expected", v));
    env.apb.rd(REG_REC_WR, v);
    if (int'(v) >= new_size) env.error($sformatf("REC_WR %0d at the end, ring of %0d", v, new_size));
    for (int i = n_before; i < env.mon.items.size(); i++) later++;
    $display("second run: %0d records; ring watch: %0d records and %0d LLR beats checked for placement, %0d errors",
             later, rw_rec_written, rw_llr_beats, rw_errors);
    if (later < 12) env.error($sformatf("only %0d records after the change", later));
  endtask

  task automatic cut_llr_at(int c, longint at, int first_full, output int size);
    int unsigned wr;
    env.wait_time(at);
    rw_llr_logging[c] = 1'b1;
    cut_llr_running(c, first_full, size, wr);
    $display("carrier %0d: LLR_SIZE cut to %0d bytes at %0d with LLR_WR %0d; later bursts from seq %0d", c, size,
             env.top.now, wr, first_full);
    if (size < int'(wr)) env.sb.hit("llr_size_cut_below_wr_running");
  endtask

  // ---------------------------------------------------------------------------
  // RINGS CUT WHILE RUNNING
  // ---------------------------------------------------------------------------
  // Three carriers get LLR_SIZE cut below LLR_WR in the payload of one of
  // their bursts, and the record ring of 256 is cut to 8 records in the
  // middle of superframe 1, without waiting for IDLE. The host takes each
  // record as it was written on the bus, in write order (the ring watch
  // queues them), so that records placed by the old ring, or overwritten
  // through a read pointer beyond the new size, are read too; it frees LLR
  // space and record slots as usual. A burst in flight at a change (opened
  // by 64 clocks after it, with its feed need less than two lane drains
  // before it) is checked for order and outcome, and its placement is free;
  // for a change of its LLR ring it may also be dropped for LLR space or
  // overflow. Every burst that opens later is checked in full: its carrier's
  // LLR writes end with exactly the beats of its allocation in the ring as
  // written, its LLR offset follows RING_NEXT, RING_NEXT and LLR_WR stay
  // below LLR_SIZE, its record goes to the next index of the record ring as
  // written and never into a full one, and contents, order and outcome are
  // checked (the cut LLR rings are sized so that each later burst's fit is
  // certain, see ring_fates). The block must reach IDLE, with REC_WR at the
  // index after the last record written.
  task automatic ring_cut_running();
    plan_knobs k = all_carriers();
    plan_gen g;
    plan_bank b;
    int cut[3] = '{2, 9, 13};
    longint at[3];
    longint at_rec;
    int first_full[3];
    int size[3];
    int rec_first_full[16];
    int rec_size = 8;
    int loose_rec = 0;
    int unsigned v;
    k.periods = '{24.0, 32.0};
    k.alternate = 1'b1;
    k.rolloff = 0;
    k.len_min = 128;
    k.len_max = 400;
    k.max_bursts = 8;
    k.b2b_percent = 40;
    k.load = 0.6;
    k.llr6_random = 1'b1;
    env.rec_ring_size = 256;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    require('{"llr_size_cut_below_wr_running", "rec_size_cut_below_wr_running", "record_ring_wrap"});
    env.reset(8, 1'b1);
    g = new(k, env.sf_len);
    b = g.make(env.uw);
    fork
      ring_watch();
    join_none
    rw_by_address = 1'b1;
    env.mon.by_address = 1'b1;
    env.program_common();
    env.start_plan(b, 3);

    // Each LLR cut in the payload of a burst of superframe 1, the record cut
    // in the middle of superframe 1
    foreach (cut[i]) begin
      int c = cut[i];
      at[i] = -1;
      foreach (env.pred.expected[c][j]) begin
        tx_burst x = env.pred.expected[c][j].burst;
        if (at[i] < 0 && x != null && x.present && x.superframe == 1 && x.payload_symbols() >= 64)
          at[i] = longint'(x.t_s + (x.uw_len + 24) * x.period);
      end
      if (at[i] < 0) begin
        env.error($sformatf("carrier %0d has no burst in superframe 1 to cut its ring under", c));
        return;
      end
      first_full[i] = first_after(c, real'(at[i]) + 64.0);
    end
    at_rec = env.t_sf(1) + env.sf_len / 2;
    for (int c = 0; c < 16; c++) rec_first_full[c] = first_after(c, real'(at_rec) + 64.0);

    // Bursts in flight at a change
    foreach (cut[i]) begin
      int c = cut[i];
      foreach (env.pred.expected[c][j]) begin
        exp_record r = env.pred.expected[c][j];
        tx_burst x = r.burst;
        if (x == null || j >= first_full[i] || x.need_end + 2.0 * LANE_DRAIN < real'(at[i])) continue;
        r.allowed |= OK_LLR_SPACE | OK_LLR_OVERFLOW;
        r.burst = null;
        r.note = "in flight when the LLR ring was cut";
        env.sb.ring_loose_rec[c * 65536 + r.seq] = 1'b1;
        rw_llr_loose[c * 65536 + r.seq] = 1'b1;
        rw_llr_loose_left[c]++;
      end
    end
    for (int c = 0; c < 16; c++) begin
      foreach (env.pred.expected[c][j]) begin
        exp_record r = env.pred.expected[c][j];
        if (j >= rec_first_full[c] || (r.burst != null && r.burst.need_end + 2.0 * LANE_DRAIN < real'(at_rec)) ||
            (r.burst == null && r.t_open + 4.0 * LANE_DRAIN < real'(at_rec)))
          continue;
        rw_rec_loose[c * 65536 + r.seq] = 1'b1;
        loose_rec++;
      end
    end

    fork
      begin
        env.wait_time(at_rec);
        env.apb.rd(REG_REC_WR, v);
        env.apb.wr(REG_REC_SIZE, rec_size);
        env.mon.rec_size = rec_size;
        env.rec_ring_size = rec_size;
        $display("record ring cut to %0d at %0d with REC_WR %0d; %0d records may lie in either ring", rec_size,
                 env.top.now, v, loose_rec);
        if (int'(v) >= rec_size) env.sb.hit("rec_size_cut_below_wr_running");
      end
      cut_llr_at(cut[0], at[0], first_full[0], size[0]);
      cut_llr_at(cut[1], at[1], first_full[1], size[1]);
      cut_llr_at(cut[2], at[2], first_full[2], size[2]);
    join
    env.stop_at_frame(3);
    finish_run();
    env.apb.rd(REG_STATUS, v);
    if (!v[0]) env.error($sformatf("STATUS 0x%0x at the end, IDLE expected", v));
    env.apb.rd(REG_REC_WR, v);
    if (int'(v) != rw_norm(rw_rec_next, rec_size))
      env.error($sformatf("REC_WR %0d at the end, the last record was written at index %0d of the ring of %0d", v,
                          rw_rec_next - 1, rec_size));
    foreach (cut[i]) begin
      later_ring_check(cut[i], first_full[i], size[i], -1, $sformatf("carrier %0d", cut[i]));
      rw_llr_exact(cut[i], first_full[i], rw_llr_base[cut[i]], size[i], 1'b1, $sformatf("carrier %0d", cut[i]));
    end
    begin
      int in_new = 0;
      foreach (env.mon.items[i]) begin
        rec_item r = env.mon.items[i];
        if (carrier_valid(r.carrier) && r.seq >= rec_first_full[r.carrier]) in_new++;
      end
      $display("%0d records of bursts opened after the record ring was cut, each at its index of the ring of %0d",
               in_new, rec_size);
      if (in_new < 2 * rec_size) env.error($sformatf("only %0d records after the record ring was cut", in_new));
    end
    $display("ring watch: %0d records and %0d LLR beats checked for placement, %0d errors", rw_rec_written,
             rw_llr_beats, rw_errors);
    if (rw_rec_written == 0 || rw_llr_beats == 0) env.error("ring watch saw no write");
  endtask

  // ---------------------------------------------------------------------------
  // LLR_BASE WRITTEN AROUND THE ISSUE OF A CHUNK
  // ---------------------------------------------------------------------------
  // doc/interface.rst, AXI and Ordering and races. Carrier 4 alone sends one
  // 8PSK burst of 4,000 symbols at 3.2 Msym/s with 6-bit LLRs, then a short
  // one. At each sweep point the AXI slave withholds BVALID until four LLR
  // writes are outstanding, so the next chunk (ring offset o) waits, and
  // LLR_BASE is written A, with A + o mid-page. About 1,100 clocks later the
  // first response is released in clock E, and LLR_BASE is written B, with
  // B + o 64 bytes (second pass 8 bytes) before a page end, so that the
  // chunk's 16 beats reach past the page end at B. B holds from clock T + s,
  // s = -2 .. +2, where T = E + L is the clock of the chunk's AWVALID and L
  // is measured at a first point without B (with L = 2, s = -1 puts the
  // access phase in clock E).
  //
  // Every AW is checked against the 4 KB rule, and each point must show the
  // waiting chunk's AW within two clocks of T + s. The long burst is in
  // flight at every change, so each of its beats may lie at its ring offset
  // from any base in effect before its AW (LLR_SIZE is unchanged). The short
  // burst must lie in the ring at the last base. Every beat is also copied
  // to a ring at a fixed address that the record monitor reads, so the
  // scoreboard checks both bursts in full. The host is away during the
  // sweep, when no record is due.
  localparam int PW_C = 4;
  localparam int unsigned PW_REGION = LLR_BASE_ADDR + PW_C * LLR_STRIDE;
  localparam int unsigned PW_CANON = PW_REGION + 32'h000C_0000;

  bit pw_aw_wait;  // AWVALID without AWREADY in the last clock
  int pw_outstanding;
  longint pw_aw_beats;  // beats of every AW accepted
  longint pw_w_beats;
  longint pw_llr_beats;  // beats of carrier PW_C's LLR AWs accepted
  longint pw_beats_placed;  // of them, paired with their data
  int pw_aw_checked;
  int pw_cross;
  int pw_place_errors;
  int pw_size;
  int pw_first_beats;  // beats of the long burst's allocation
  // Carrier PW_C's LLR AWs, by the clock in which AWVALID rose
  longint pw_aw_clock[$];
  int unsigned pw_aw_addr[$];
  int pw_aw_len[$];
  // LLR_BASE of carrier PW_C as written, with the access phase of each write
  int unsigned pw_base[$];
  longint pw_base_clock[$];
  longint pw_b_clock[$];  // clocks of write responses

  // The 4 KB rule on every AW, in the first clock of its AWVALID (the
  // falling edge, before the clock ends)
  task automatic pw_aw_watch();
    forever begin
      @(negedge env.top.clk);
      if (env.top.rst_n !== 1'b1) continue;
      if (env.axi.awvalid === 1'b1 && !pw_aw_wait) begin
        int unsigned a = env.axi.awaddr;
        int len = int'(env.axi.awlen);
        int page_left = 4096 - int'(a[11:0]);
        pw_aw_checked++;
        if (8 * (len + 1) > page_left) begin
          pw_cross++;
          env.error($sformatf(
                    "AW in clock %0d at 0x%08x with AWLEN %0d (%0d bytes, to 0x%08x) crosses the 4 KB boundary at 0x%08x; expected AWLEN %0d at most, ending at 0x%08x, the rest in a later burst",
                    env.top.now, a, len, 8 * (len + 1), a + 8 * (len + 1) - 1, (a | 32'hfff) + 1,
                    page_left / 8 - 1, a | 32'hfff));
        end
        if (a >= PW_REGION && a < PW_REGION + LLR_STRIDE) begin
          pw_aw_clock.push_back(env.top.now);
          pw_aw_addr.push_back(a);
          pw_aw_len.push_back(len);
        end
      end
    end
  endtask

  // One LLR beat of carrier PW_C, the k-th since reset, at ring offset 8 k:
  // its base must be one in effect before its AW (nbase of them written), the
  // last one for the burst after the sweep. The beat is copied to the ring at
  // PW_CANON, which the record monitor reads.
  function void pw_llr_beat(int unsigned a, bit [63:0] d, bit [7:0] strb, int nbase);
    longint k = pw_beats_placed++;
    int unsigned ofs = int'((8 * k) % pw_size);
    bit [28:0] cw = 29'((PW_CANON + ofs) >> 3);
    bit [63:0] w = env.mem.mem.exists(cw) ? env.mem.mem[cw] : 64'h0;
    bit ok = 1'b0;
    for (int by = 0; by < 8; by++) if (strb[by]) w[8*by+:8] = d[8*by+:8];
    env.mem.mem[cw] = w;
    if (k < pw_first_beats) begin
      for (int i = 0; i < nbase; i++) if (a - ofs == pw_base[i]) ok = 1'b1;
    end else ok = nbase > 0 && a - ofs == pw_base[nbase-1];
    if (!ok && pw_place_errors++ < 10)
      env.error($sformatf("LLR beat %0d of carrier %0d (%s) at 0x%08x: ring offset %0d from 0x%08x, not from %s",
                          k, PW_C, (k < pw_first_beats) ? "the long burst, in flight" : "the burst after the sweep",
                          a, ofs, a - ofs,
                          (k < pw_first_beats) ? "a base written before its AW" :
                          $sformatf("LLR_BASE 0x%08x", (nbase > 0) ? pw_base[nbase-1] : 0)));
  endfunction

  // Handshakes, data pairing and LLR_BASE writes at the ports
  task automatic pw_port_watch();
    virtual sd_tb_apb_if apb = env.apb.vif;
    int unsigned aw_addr[$];
    int aw_len[$];
    int aw_nbase[$];
    bit [63:0] w_data[$];
    bit [7:0] w_strb[$];
    int beat = 0;
    forever begin
      @(posedge env.top.clk);
      if (env.top.rst_n !== 1'b1) begin
        aw_addr.delete();
        aw_len.delete();
        aw_nbase.delete();
        w_data.delete();
        w_strb.delete();
        beat = 0;
        pw_aw_wait = 1'b0;
        pw_outstanding = 0;
        continue;
      end
      if (env.axi.awvalid === 1'b1 && env.axi.awready === 1'b1) begin
        int unsigned a = env.axi.awaddr;
        aw_addr.push_back(a);
        aw_len.push_back(int'(env.axi.awlen));
        aw_nbase.push_back(pw_base.size());
        pw_outstanding++;
        pw_aw_beats += env.axi.awlen + 1;
        if (a >= PW_REGION && a < PW_REGION + LLR_STRIDE) pw_llr_beats += env.axi.awlen + 1;
      end
      pw_aw_wait = env.axi.awvalid === 1'b1 && env.axi.awready !== 1'b1;
      if (env.axi.wvalid === 1'b1 && env.axi.wready === 1'b1) begin
        w_data.push_back(env.axi.wdata);
        w_strb.push_back(env.axi.wstrb);
        pw_w_beats++;
      end
      while (aw_addr.size() > 0 && w_data.size() > 0) begin
        int unsigned a = aw_addr[0] + 8 * beat;
        bit [63:0] d = w_data.pop_front();
        bit [7:0] strb = w_strb.pop_front();
        if (aw_addr[0] >= PW_REGION && aw_addr[0] < PW_REGION + LLR_STRIDE) pw_llr_beat(a, d, strb, aw_nbase[0]);
        if (beat == aw_len[0]) begin
          void'(aw_addr.pop_front());
          void'(aw_len.pop_front());
          void'(aw_nbase.pop_front());
          beat = 0;
        end else beat++;
      end
      if (env.axi.bvalid === 1'b1 && env.axi.bready === 1'b1) begin
        pw_outstanding--;
        pw_b_clock.push_back(env.top.now);
      end
      if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pready === 1'b1 && apb.pwrite === 1'b1 &&
          apb.pslverr !== 1'b1 && int'(apb.paddr) == REG_LLR + 16 * PW_C) begin
        pw_base.push_back(merge((pw_base.size() > 0) ? pw_base[$] : 0, apb.pwdata, apb.pstrb) & 32'hffff_fff8);
        pw_base_clock.push_back(env.top.now);
      end
    end
  endtask

  task automatic llr_base_page_sweep();
    int c = PW_C;
    plan_bank b = new();
    tx_burst x0;
    tx_burst x1;
    int page_dist[2] = '{64, 8};
    int n_points = 1 + 2 * 5;
    int done_points = 0;
    int lat = 1;
    longint last_base_write = 0;
    int unsigned v;
    b.cfg[c].enable = 1'b1;
    b.cfg[c].set_period(20.0);
    b.cfg[c].rolloff = 0;
    b.cfg[c].set_nco_hz(0.0);
    b.cfg[c].llr6 = 1'b1;
    b.add(mk(c, 120, 4000, 2, 2, 4));
    b.add(mk(c, 120 + 4000 + 200, 300, 2, 2, 4));
    b.build();
    env.sf_len = 131072;
    env.bk.esn0_db = 26.0;
    env.bk.gain_step_db = 0.0;
    env.bk.f_off_max = 0.003;
    env.bk.strong_mask = 0;
    env.mem.aw_stall = 0;
    env.mem.w_stall = 0;
    env.mem.b_stall = 0;
    env.reset(8, 1'b1);
    pw_size = env.llr_ring_size[c];
    fork
      ring_watch();
      pw_port_watch();
      pw_aw_watch();
    join_none
    env.program_common();
    env.mon.llr_base[c] = PW_CANON;
    env.start_plan(b, 1);
    if (env.pred.expected[c].size() != 2 || env.pred.expected[c][0].burst == null ||
        env.pred.expected[c][1].burst == null) begin
      env.error($sformatf("carrier %0d: %0d tickets, two bursts expected", c, env.pred.expected[c].size()));
      return;
    end
    x0 = env.pred.expected[c][0].burst;
    x1 = env.pred.expected[c][1].burst;
    pw_first_beats = (x0.llr_bytes() + 7) / 8;
    // The long burst is in flight at every change: its beats are checked
    // here and by rw_llr_exact's count, not by the ring watch's placement
    rw_llr_logging[c] = 1'b1;
    rw_llr_loose[c * 65536 + 0] = 1'b1;
    rw_llr_loose_left[c] = 1;
    $display("carrier %0d: burst 0 of %0d symbols from %.0f to %.0f, %0d LLR bytes; burst 1 opens at %.0f",
             c, x0.entry.length, x0.t_s, x0.t_end, x0.llr_bytes(), x1.t_open);

    // The sweep starts with the LLR stream, the host away (no record is due)
    while (pw_llr_beats == 0 && env.top.now < longint'(x0.t_end)) @(posedge env.top.clk);
    env.mon.enabled = 1'b0;
    for (int p = 0; p < n_points; p++) begin
      bit calibrate = p == 0;
      int s = calibrate ? 0 : (p - 1) % 5 - 2;
      int d = calibrate ? 0 : page_dist[(p-1)/5];
      longint t0;
      longint t4;
      longint e;
      longint w = -1;
      longint e_seen = -1;
      int k_aw = -1;
      int unsigned o;
      int unsigned base_a;
      int unsigned base_b;
      int unsigned rdata;
      bit slverr;
      longint t_done;
      if (env.top.now + 6000 > longint'(x0.t_end)) begin
        env.error($sformatf("only %0d of %0d sweep points fit in the long burst", done_points, n_points));
        break;
      end
      // Four writes outstanding, AW and W complete
      env.mem.b_hold_until = 64'h7fff_ffff_ffff_ffff;
      t0 = env.top.now;
      while (!(pw_outstanding == 4 && pw_w_beats == pw_aw_beats) && env.top.now < t0 + 8000)
        @(posedge env.top.clk);
      if (pw_outstanding != 4) begin
        env.error($sformatf("sweep point %0d: %0d writes outstanding %0d clocks into the hold of B", p,
                            pw_outstanding, env.top.now - t0));
        env.mem.b_hold_until = -1;
        break;
      end
      t4 = env.top.now;
      o = int'((8 * pw_llr_beats) % pw_size);
      base_a = PW_REGION + 32'h2_0000 + ((32'h1000 + 32'h7c0 - (o & 32'hfff)) & 32'hfff);
      base_b = PW_REGION + 32'h6_0000 + ((32'h2000 - d - (o & 32'hfff)) & 32'hfff);
      env.apb.wr(REG_LLR + 16 * c, base_a);
      last_base_write = env.top.now;
      // At least 16 words of the chunk at offset o waiting in staging
      env.wait_time(t4 + 1100);
      e = env.top.now + 32;
      env.mem.b_hold_until = e;
      if (!calibrate) begin
        w = e + lat - 1 + s;
        access_at(w - 1, 1'b1, REG_LLR + 16 * c, base_b, rdata, slverr, t_done);
        last_base_write = t_done;
        if (slverr || t_done != w)
          env.error($sformatf("sweep point %0d: LLR_BASE write meant for clock %0d done in clock %0d, PSLVERR %0d",
                              p, w, t_done, slverr));
      end
      // The release and the waiting chunk's AW
      while (env.top.now < e + 64) @(posedge env.top.clk);
      foreach (pw_b_clock[i]) if (e_seen < 0 && pw_b_clock[i] >= e) e_seen = pw_b_clock[i];
      foreach (pw_aw_clock[i]) if (k_aw < 0 && pw_aw_clock[i] > t4) k_aw = i;
      if (e_seen != e)
        env.error($sformatf("sweep point %0d: first write response released in clock %0d, meant for clock %0d",
                            p, e_seen, e));
      if (k_aw < 0) begin
        env.error($sformatf("sweep point %0d: no LLR AW after the release in clock %0d", p, e));
        continue;
      end
      if (pw_aw_clock[k_aw] <= e || (pw_aw_addr[k_aw] != base_a + o && pw_aw_addr[k_aw] != base_b + o))
        env.error($sformatf("sweep point %0d: first LLR AW after four outstanding in clock %0d at 0x%08x, expected after the release in clock %0d at ring offset %0d (0x%08x or 0x%08x)",
                            p, pw_aw_clock[k_aw], pw_aw_addr[k_aw], e, o, base_a + o, base_b + o));
      if (calibrate) begin
        lat = int'(pw_aw_clock[k_aw] - e);
        $display("sweep calibration: 4 writes outstanding in clock %0d, chunk at ring offset %0d waits, LLR_BASE 0x%08x; first response released in clock %0d, AW in clock %0d at 0x%08x AWLEN %0d: AWVALID %0d clocks after the release",
                 t4, o, base_a, e, pw_aw_clock[k_aw], pw_aw_addr[k_aw], pw_aw_len[k_aw], lat);
        if (lat < 1 || lat > 8) begin
          env.error($sformatf("sweep calibration: AWVALID %0d clocks after the release", lat));
          lat = 1;
        end
        done_points++;
      end else begin
        longint rel = pw_aw_clock[k_aw] - (w + 1);
        $display("sweep point %0d, s %0d, %0d bytes before a page end: chunk at ring offset %0d; LLR_BASE 0x%08x, then 0x%08x in clock %0d (holds from %0d); first response released in clock %0d; AW in clock %0d at 0x%08x AWLEN %0d (%0d clocks from the new base)",
                 p, s, d, o, base_a, base_b, w, w + 1, e_seen, pw_aw_clock[k_aw], pw_aw_addr[k_aw],
                 pw_aw_len[k_aw], rel);
        if (rel < -2 || rel > 2)
          env.error($sformatf("sweep point %0d: the waiting chunk issued in clock %0d, not within two clocks of clock %0d, the first in which LLR_BASE 0x%08x holds; the point proves nothing",
                              p, pw_aw_clock[k_aw], w + 1, base_b));
        else done_points++;
      end
      // Responses flow again before the next hold
      env.clocks(64);
    end
    env.mem.b_hold_until = -1;
    env.mon.enabled = 1'b1;
    $display("%0d of %0d sweep points issued the waiting chunk around the LLR_BASE write", done_points, n_points);
    if (done_points != n_points) env.error($sformatf("%0d of %0d sweep points done", done_points, n_points));
    if (real'(last_base_write) + 64.0 >= x1.t_open)
      env.error($sformatf("last LLR_BASE write in clock %0d, burst 1 opens at %.0f", last_base_write, x1.t_open));
    env.stop_at_frame(1);
    finish_run();
    env.apb.rd(REG_STATUS, v);
    if (!v[0]) env.error($sformatf("STATUS 0x%0x at the end, IDLE expected", v));
    later_ring_check(c, 1, pw_size, -1, $sformatf("carrier %0d", c));
    rw_llr_exact(c, 1, pw_base[$], pw_size, 1'b1, $sformatf("carrier %0d, burst after the sweep", c));
    if (env.mon.items.size() != 2 || env.sb.n_status[0] != 2)
      env.error($sformatf("%0d records, %0d detected; both bursts must be detected", env.mon.items.size(),
                          env.sb.n_status[0]));
    if (pw_beats_placed != pw_llr_beats || pw_beats_placed == 0)
      env.error($sformatf("%0d LLR beats paired with data of %0d accepted", pw_beats_placed, pw_llr_beats));
    $display("4 KB rule: %0d AWs checked, %0d cross a page; %0d LLR beats of carrier %0d placed from %0d bases, %0d misplaced",
             pw_aw_checked, pw_cross, pw_beats_placed, c, pw_base.size(), pw_place_errors);
    $display("ring watch: %0d records and %0d LLR beats checked for placement, %0d errors", rw_rec_written,
             rw_llr_beats, rw_errors);
    if (pw_aw_checked == 0) env.error("no AW checked");
  endtask

  task automatic run_ring(string test);
    case (test)
      "llr_ring_cut_idle": llr_ring_cut_idle();
      "rec_ring_cut_idle": rec_ring_cut_idle(1'b0);
      "rec_ring_cut_idle_rd_kept": rec_ring_cut_idle(1'b1);
      "ring_cut_running": ring_cut_running();
      "llr_base_page_sweep": llr_base_page_sweep();
      default: env.error({"unknown test ", test});
    endcase
  endtask
