// Reference model and AXI memory for the DMA testbench.
package tb_pkg;
  import sd_pkg::*;
  import sd_tb_math_pkg::bits_of;
  import sd_tb_hdr_pkg::*;

  // ---------------------------------------------------------------------------
  // AXI SLAVE MEMORY
  // ---------------------------------------------------------------------------
  class axi_memory;
    byte unsigned mem[longint unsigned];
    int aw_stall_pct;
    int w_stall_pct;
    int b_stall_pct;
    int err_pct;  // error responses on writes inside [err_lo, err_hi)
    longint unsigned err_lo;
    longint unsigned err_hi;
    int err_on_record;  // error on the first record write from this write number, -1 none
    longint unsigned rec_lo;  // record ring
    longint unsigned rec_hi;
    int writes;
    int errors;
    // write addresses that got an error response, with the cycle
    longint unsigned err_addr[$];
    longint unsigned err_len[$];
    longint unsigned err_time[$];

    function new();
      aw_stall_pct = 0;
      w_stall_pct = 0;
      b_stall_pct = 0;
      err_pct = 0;
      err_lo = 0;
      err_hi = 0;
      err_on_record = -1;
      rec_lo = 0;
      rec_hi = 0;
      clear();
    endfunction

    function void clear();
      mem.delete();
      writes = 0;
      errors = 0;
      err_addr.delete();
      err_len.delete();
      err_time.delete();
    endfunction

    function byte unsigned read8(longint unsigned addr);
      if (mem.exists(addr)) return mem[addr];
      return 8'hxx;
    endfunction

    function logic [63:0] read64(longint unsigned addr);
      logic [63:0] value;
      for (int k = 0; k < 8; k++) value[8*k+:8] = mem.exists(addr + k) ? mem[addr+k] : 8'hxx;
      return value;
    endfunction

    function bit decide_error(longint unsigned addr, int beats, longint unsigned now);
      bit err;
      err = 0;
      if (err_on_record >= 0 && writes >= err_on_record && addr >= rec_lo && addr < rec_hi) begin
        err = 1;
        err_on_record = -1;
      end
      if (err_pct > 0 && addr >= err_lo && addr < err_hi && $urandom_range(99) < err_pct) err = 1;
      writes++;
      if (err) begin
        errors++;
        err_addr.push_back(addr);
        err_len.push_back(8 * beats);
        err_time.push_back(now);
      end
      return err;
    endfunction

    // any error on a write that overlaps [lo, lo+len) after a time
    function bit error_in(longint unsigned lo, longint unsigned len, longint unsigned since);
      foreach (err_addr[i]) begin
        if (err_time[i] >= since && err_addr[i] < lo + len && lo < err_addr[i] + err_len[i])
          return 1;
      end
      return 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // RING SETTINGS
  // ---------------------------------------------------------------------------
  typedef struct {
    longint unsigned at;
    longint unsigned base;
    int size;
    int hdrs;  // headers sent before the change
  } llr_epoch_t;

  typedef struct {
    longint unsigned at;
    longint unsigned base;
    int size;
    int issued;  // tickets issued before the change
  } rec_epoch_t;

  // An offset or index at or beyond the ring size counts as 0
  function automatic int wrap_ofs(longint unsigned value, longint unsigned size);
    return (value >= size) ? 0 : int'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // EXPECTED RECORD
  // ---------------------------------------------------------------------------
  typedef enum int {
    FATE_MISS,
    FATE_DETECT,
    FATE_ISSUE_DROP,
    FATE_RUN
  } fate_t;

  class burst_job;
    carrier_t carrier;
    seq_t seq;
    fate_t fate;
    reason_t issue_reason;
    logic [SF_W-1:0] superframe;
    logic [ENTRY_W-1:0] entry;
    logic bank;
    // detected bursts
    mod_t modulation;
    logic llr6;
    int symbols;  // payload symbols
    int length_m1;
    uw_len_t uw_length;
    int drop_at;  // item index of an upstream drop, -1 none
    // Estimates in the header layout that sd_est once held. Verilator orders
    // the $urandom draws into a packed struct by its layout, and this keeps
    // each seed's stimulus.
    tb_hdr_t hdr;
    logic [5:0] llrs[$];
    // filled by the model at the header
    bit header_sent;
    bit allocated;
    int bytes;
    int alloc_bytes;
    int offset;
    int ring_next;
    longint unsigned hdr_time;
    longint unsigned ring_base;
    int ring_size;
    longint unsigned end_time;  // last input of the burst: ticket, miss or last item

    function int bits();
      return bits_of(modulation);
    endfunction

    function void make_llrs();
      llrs.delete();
      for (int k = 0; k < symbols * bits(); k++) begin
        logic [5:0] v;
        v = 6'($urandom);
        if (!llr6) v = {{2{v[3]}}, v[3:0]};
        llrs.push_back(v);
      end
    endfunction

    function int llr_bytes();
      return llr6 ? llrs.size() : (llrs.size() + 1) / 2;
    endfunction

    // byte i of the burst as it must sit in memory
    function byte unsigned llr_byte(int i);
      if (llr6) return (i < llrs.size()) ? {{2{llrs[i][5]}}, llrs[i]} : 8'h00;
      else begin
        byte unsigned b;
        b = 0;
        if (2 * i < llrs.size()) b[3:0] = llrs[2*i][3:0];
        if (2 * i + 1 < llrs.size()) b[7:4] = llrs[2*i+1][3:0];
        return b;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL OF RECORDS AND RINGS
  // ---------------------------------------------------------------------------
  class dma_model;
    burst_job expect_q[NUM_CARRIERS][$];
    int wr[NUM_CARRIERS];  // LLR_WR
    int last_next[NUM_CARRIERS];
    int errors;
    int checked;
    int n_detected;
    int n_dropped;
    int n_missed;
    int n_reason[8];
    int overflow_of[NUM_CARRIERS];
    int detected_of[NUM_CARRIERS];
    bit allow_overflow;

    // ring settings since reset, oldest first
    llr_epoch_t llr_hist[NUM_CARRIERS][$];
    rec_epoch_t rec_hist[$];
    int hdr_count[NUM_CARRIERS];  // headers sent
    int hdr_checked[NUM_CARRIERS];  // records checked of bursts with a header
    longint in_flight_until[NUM_CARRIERS];  // last record write of a burst across a change
    int llr_moves[NUM_CARRIERS][$];  // LLR_WR values in the order seen
    int rec_chain;  // REC_WR after the last record

    // ring cut events
    int n_llr_wrap;  // allocations at 0 because LLR_WR was at or beyond LLR_SIZE
    int n_llr_rd_stale;  // allocations with LLR_RD at or beyond LLR_SIZE
    int n_space_stale;  // space drops with LLR_RD at or beyond LLR_SIZE
    int n_next_cut;  // RING_NEXT read 0 from an end at or beyond LLR_SIZE
    int n_rec_wrap;  // records at index 0 because REC_WR was at or beyond REC_SIZE
    int n_llr_placed;  // allocations checked for placement after a change
    int n_llr_unplaced;  // allocations across a change, placement not checked
    int n_rec_across;  // records selected around a REC change
    int n_llr_split;  // bursts across a base change with every word in one of its rings
    localparam int CHANGE_MARGIN = 8;  // clocks around a ring change counted as either side

    function new();
      reset();
      allow_overflow = 0;
    endfunction

    function void reset();
      foreach (expect_q[c]) expect_q[c].delete();
      foreach (wr[c]) begin
        wr[c] = 0;
        last_next[c] = 0;
      end
      errors = 0;
      checked = 0;
      n_detected = 0;
      n_dropped = 0;
      n_missed = 0;
      foreach (n_reason[i]) n_reason[i] = 0;
      foreach (overflow_of[c]) begin
        overflow_of[c] = 0;
        detected_of[c] = 0;
        llr_hist[c].delete();
        hdr_count[c] = 0;
        hdr_checked[c] = 0;
        in_flight_until[c] = -1000;
        llr_moves[c].delete();
      end
      rec_hist.delete();
      rec_chain = 0;
      n_llr_wrap = 0;
      n_llr_rd_stale = 0;
      n_space_stale = 0;
      n_next_cut = 0;
      n_rec_wrap = 0;
      n_llr_placed = 0;
      n_llr_unplaced = 0;
      n_rec_across = 0;
      n_llr_split = 0;
    endfunction

    // RING SETTINGS
    function void llr_change(int c, longint unsigned base, int size, longint unsigned now);
      llr_epoch_t e;
      e.at   = now;
      e.base = base;
      e.size = size;
      e.hdrs = hdr_count[c];
      llr_hist[c].push_back(e);
    endfunction

    function void rec_change(longint unsigned base, int size, int issued, longint unsigned now);
      rec_epoch_t e;
      e.at = now;
      e.base = base;
      e.size = size;
      e.issued = issued;
      rec_hist.push_back(e);
    endfunction

    // settings of carrier c that held at some time in [t0, t1]
    function void llr_epochs_in(int c, longint signed t0, longint signed t1,
                                ref llr_epoch_t out[$]);
      out.delete();
      foreach (llr_hist[c][i]) begin
        if (longint'(llr_hist[c][i].at) > t1) break;
        if (i + 1 < llr_hist[c].size() && longint'(llr_hist[c][i+1].at) <= t0) continue;
        out.push_back(llr_hist[c][i]);
      end
    endfunction

    function void rec_epochs_in(longint signed t0, longint signed t1, ref rec_epoch_t out[$]);
      out.delete();
      foreach (rec_hist[i]) begin
        if (longint'(rec_hist[i].at) > t1) break;
        if (i + 1 < rec_hist.size() && longint'(rec_hist[i+1].at) <= t0) continue;
        out.push_back(rec_hist[i]);
      end
    endfunction

    function bit llr_changed_in(int c, longint signed t0, longint signed t1);
      for (int i = 1; i < llr_hist[c].size(); i++)
      if (longint'(llr_hist[c][i].at) >= t0 && longint'(llr_hist[c][i].at) <= t1) return 1;
      return 0;
    endfunction

    function bit llr_size_changed_in(int c, longint signed t0, longint signed t1);
      for (int i = 1; i < llr_hist[c].size(); i++)
      if (longint'(llr_hist[c][i].at) >= t0 && longint'(llr_hist[c][i].at) <= t1
          && llr_hist[c][i].size != llr_hist[c][i-1].size)
        return 1;
      return 0;
    endfunction

    function bit llr_size_fixed(int c);
      foreach (llr_hist[c][i]) if (llr_hist[c][i].size != llr_hist[c][0].size) return 0;
      return 1;
    endfunction

    // An LLR write must lie in the carrier's ring as it stands, or in an
    // earlier ring while a burst allocated before the change is unrecorded.
    function bit llr_write_inside(int c, longint unsigned addr, int bytes);
      for (int i = llr_hist[c].size() - 1; i >= 0; i--) begin
        if (i < llr_hist[c].size() - 1 && hdr_checked[c] >= llr_hist[c][i+1].hdrs) break;
        if (addr >= llr_hist[c][i].base && addr + bytes <= llr_hist[c][i].base + llr_hist[c][i].size)
          return 1;
      end
      return 0;
    endfunction

    function void show_llr_rings(int c);
      foreach (llr_hist[c][i])
      $display(
          "  ring from %0d: base 0x%0h size %0d, %0d headers before, %0d checked",
          llr_hist[c][i].at,
          llr_hist[c][i].base,
          llr_hist[c][i].size,
          llr_hist[c][i].hdrs,
          hdr_checked[c]
      );
    endfunction

    // The same for records: slot of the ring as it stands, or of an earlier
    // ring while a record of a ticket issued before the change is unchecked.
    function bit rec_write_inside(longint unsigned addr, int beats);
      if (beats != 4) return 0;
      for (int i = rec_hist.size() - 1; i >= 0; i--) begin
        if (i < rec_hist.size() - 1 && checked >= rec_hist[i+1].issued) break;
        if (addr >= rec_hist[i].base && addr < rec_hist[i].base + 32 * rec_hist[i].size
            && (addr - rec_hist[i].base) % 32 == 0)
          return 1;
      end
      return 0;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, msg);
    endfunction

    // Allocation at the header, from the ring settings of that clock
    function void header(burst_job job, llr_ring_cfg_t ring, longint unsigned now);
      int c;
      int used;
      int words;
      c = job.carrier;
      job.header_sent = 1;
      job.hdr_time = now;
      job.bytes = job.llr_bytes();
      job.alloc_bytes = ((job.bytes + 7) / 8) * 8;
      job.ring_base = ring.base;
      job.ring_size = ring.size;
      job.allocated = 0;
      hdr_count[c]++;
      if (job.drop_at == 0) return;
      if (ring.size == 0) return;
      used = (wrap_ofs(wr[c], ring.size) - wrap_ofs(ring.rd, ring.size) + int'(ring.size)) %
          int'(ring.size);
      // space left is (rd - wr - 8) modulo size
      if (job.alloc_bytes > int'(ring.size) - used - 8) begin
        if (int'(ring.rd) >= int'(ring.size)) n_space_stale++;
        return;
      end
      if (wr[c] >= int'(ring.size)) n_llr_wrap++;
      if (int'(ring.rd) >= int'(ring.size)) n_llr_rd_stale++;
      words = job.alloc_bytes;
      job.allocated = 1;
      job.offset = wrap_ofs(wr[c], ring.size);
      wr[c] = (job.offset + words) % int'(ring.size);
      job.ring_next = wr[c];
    endfunction

    // A record dropped at its header can be written before the burst's last
    // item, so its selection window may start at the record write.
    function longint selection_from(burst_job job, longint unsigned aw_time);
      return ((job.end_time < aw_time) ? longint'(job.end_time) : longint'(aw_time)) - CHANGE_MARGIN;
    endfunction

    // Record slot and REC_WR. A record selected with one REC ring setting
    // throughout lies at its write index, and one selected around a change
    // lies at the old ring's write index or anywhere in a newer ring.
    function void check_record_slot(burst_job job, longint unsigned addr, longint unsigned aw_time,
                                    int wr_after);
      rec_epoch_t epochs[$];
      rec_epochs_in(selection_from(job, aw_time), longint'(aw_time), epochs);
      if (epochs.size() == 1) begin
        int k;
        k = wrap_ofs(rec_chain, epochs[0].size);
        if (rec_chain >= epochs[0].size) n_rec_wrap++;
        if (addr != epochs[0].base + 32 * k)
          fail($sformatf(
               "carrier %0d seq %0d: record written at 0x%0h, expected slot %0d at 0x%0h",
               job.carrier,
               job.seq,
               addr,
               k,
               epochs[0].base + 32 * k
               ));
        else if (wr_after != (k + 1) % epochs[0].size)
          fail($sformatf(
               "carrier %0d seq %0d: REC_WR %0d after the record in slot %0d, expected %0d",
               job.carrier,
               job.seq,
               wr_after,
               k,
               (k + 1) % epochs[0].size
               ));
      end else begin
        bit placed;
        bit wr_ok;
        n_rec_across++;
        placed = 0;
        wr_ok  = 0;
        foreach (epochs[i]) begin
          int k;
          if (addr < epochs[i].base || addr >= epochs[i].base + 32 * epochs[i].size) continue;
          if ((addr - epochs[i].base) % 32 != 0) continue;
          k = int'((addr - epochs[i].base) / 32);
          if (i > 0 || k == wrap_ofs(rec_chain, epochs[i].size)) placed = 1;
          foreach (epochs[j]) if (wr_after == (k + 1) % epochs[j].size) wr_ok = 1;
        end
        if (!placed)
          fail($sformatf(
               "carrier %0d seq %0d: record at 0x%0h in none of the rings around a REC change",
               job.carrier,
               job.seq,
               addr
               ));
        else if (!wr_ok)
          fail($sformatf(
               "carrier %0d seq %0d: REC_WR %0d is not its slot plus one modulo a REC_SIZE",
               job.carrier,
               job.seq,
               wr_after
               ));
      end
      rec_chain = wr_after;
    endfunction

    function void check(record_t rec, axi_memory mem, bit rec_error, longint unsigned rec_addr,
                        longint unsigned rec_aw_time, int rec_wr_after, longint unsigned now);
      burst_job job;
      int c;
      status_t status;
      reason_t reason;
      bit err_seen;
      llr_epoch_t epochs[$];
      bit next_ok;
      int next_expected;
      bit bytes_stable;
      c = rec.carrier;
      if (expect_q[c].size() == 0) begin
        fail($sformatf("record of carrier %0d seq %0d without a ticket", c, rec.seq));
        return;
      end
      job = expect_q[c].pop_front();
      checked++;
      check_record_slot(job, rec_addr, rec_aw_time, rec_wr_after);

      // LLR_WR moves once per allocation, to the allocation's end
      if (job.header_sent) begin
        hdr_checked[c]++;
        if (llr_changed_in(c, longint'(job.hdr_time) - CHANGE_MARGIN, longint'(rec_aw_time)))
          if (longint'(rec_aw_time) > in_flight_until[c])
            in_flight_until[c] = longint'(rec_aw_time);
      end
      if (job.fate == FATE_DETECT && job.allocated) begin
        if (llr_moves[c].size() == 0)
          fail($sformatf("carrier %0d seq %0d: no LLR_WR move for the allocation", c, job.seq));
        else begin
          int moved;
          moved = llr_moves[c].pop_front();
          if (moved != job.ring_next)
            fail($sformatf(
                 "carrier %0d seq %0d: LLR_WR %0d after the allocation, expected %0d",
                 c,
                 job.seq,
                 moved,
                 job.ring_next
                 ));
        end
      end

      if (rec.seq !== job.seq) begin
        fail($sformatf("carrier %0d: record seq %0d, expected %0d", c, rec.seq, job.seq));
        return;
      end

      // expected status and reason
      err_seen = 0;
      case (job.fate)
        FATE_MISS: begin
          status = STATUS_MISSED;
          reason = REASON_NONE;
        end
        FATE_ISSUE_DROP: begin
          status = STATUS_DROPPED;
          reason = job.issue_reason;
        end
        FATE_RUN: begin
          status = STATUS_DROPPED;
          reason = REASON_QUEUE_FULL;
        end
        default: begin
          if (job.drop_at == 0) begin
            status = STATUS_DROPPED;
            reason = REASON_RING_OVERFLOW;
          end else if (!job.allocated) begin
            status = STATUS_DROPPED;
            reason = REASON_LLR_SPACE;
          end else begin
            err_seen = mem.error_in(job.ring_base + job.offset, job.alloc_bytes, job.hdr_time) ||
                (job.offset + job.alloc_bytes > job.ring_size && mem.error_in(
                 job.ring_base, job.offset + job.alloc_bytes - job.ring_size, job.hdr_time));
            if (job.drop_at > 0) begin
              status = STATUS_DROPPED;
              reason = REASON_RING_OVERFLOW;
            end else begin
              status = STATUS_DETECTED;
              reason = REASON_NONE;
            end
            // timing-dependent drops the model accepts as they come
            if (rec.reason == REASON_BUS_ERROR && err_seen) begin
              status = STATUS_DROPPED;
              reason = REASON_BUS_ERROR;
            end else if (rec.reason == REASON_LLR_OVERFLOW && allow_overflow) begin
              status = STATUS_DROPPED;
              reason = REASON_LLR_OVERFLOW;
            end else if (err_seen && status == STATUS_DETECTED) begin
              fail($sformatf("carrier %0d seq %0d: write error not reported", c, job.seq));
            end
          end
        end
      endcase
      if (!rec_error && (rec.status !== status || rec.reason !== reason))
        fail($sformatf(
             "carrier %0d seq %0d: status %0d reason %0d, expected %0d %0d",
             c,
             job.seq,
             rec.status,
             rec.reason,
             status,
             reason
             ));
      if (status == STATUS_DETECTED) n_detected++;
      if (status == STATUS_DROPPED) n_dropped++;
      if (status == STATUS_MISSED) n_missed++;
      n_reason[reason]++;
      if (reason == REASON_LLR_OVERFLOW) overflow_of[c]++;
      if (status == STATUS_DETECTED) detected_of[c]++;

      // A record lost to a bus error counts and moves RING_NEXT as if it had
      // been written, but its fields cannot be read back.
      if (rec_error) begin
        if (job.fate == FATE_DETECT && job.allocated) last_next[c] = job.ring_next;
        return;
      end

      // identity
      if (job.fate == FATE_RUN) begin
        if (rec.id_valid !== 1'b0 || rec.superframe !== '0 || rec.entry !== '0 || rec.bank !== 1'b0)
          fail($sformatf("carrier %0d seq %0d: run record carries an identity", c, job.seq));
      end else if (rec.id_valid !== 1'b1 || rec.superframe !== job.superframe
                   || rec.entry !== job.entry || rec.bank !== job.bank) begin
        fail($sformatf("carrier %0d seq %0d: identity differs", c, job.seq));
      end

      // estimates and format for bursts that were detected
      if (job.fate == FATE_DETECT) begin
        if (rec.modulation !== job.modulation || rec.llr6 !== job.llr6
            || rec.freq !== job.hdr.freq || rec.phase !== job.hdr.phase
            || rec.timing !== job.hdr.timing || rec.amplitude !== job.hdr.amplitude
            || rec.snr_db !== job.hdr.snr_db || rec.metric !== job.hdr.metric
            || rec.start_offset !== job.hdr.start_offset)
          fail($sformatf("carrier %0d seq %0d: estimates differ", c, job.seq));
      end else begin
        if (rec.modulation !== '0 || rec.llr6 !== 1'b0 || rec.freq !== '0 || rec.phase !== '0
            || rec.timing !== '0 || rec.amplitude !== '0 || rec.snr_db !== '0
            || rec.metric !== '0 || rec.start_offset !== '0)
          fail($sformatf("carrier %0d seq %0d: estimates not zero", c, job.seq));
      end
      if (rec.reserved3 !== '0) fail("reserved field not zero");

      // LLR offset, for allocations made and written under one LLR_SIZE. The
      // base takes no part in the allocation.
      if (job.fate == FATE_DETECT && job.allocated) begin
        last_next[c] = job.ring_next;
        if (llr_size_changed_in(
                c, longint'(job.hdr_time) - CHANGE_MARGIN, longint'(rec_aw_time)
            )) begin
          n_llr_unplaced++;
        end else if (rec.llr_offset !== RING_OFS_W'(job.offset)) begin
          fail($sformatf(
               "carrier %0d seq %0d: offset %0d, expected %0d",
               c,
               job.seq,
               rec.llr_offset,
               job.offset
               ));
        end
      end else if (rec.llr_offset !== '0) begin
        fail($sformatf(
             "carrier %0d seq %0d: offset %0d without allocation", c, job.seq, rec.llr_offset));
      end

      // RING_NEXT is the carrier's end, read 0 at or beyond LLR_SIZE at the selection
      llr_epochs_in(c, selection_from(job, rec_aw_time), longint'(rec_aw_time), epochs);
      next_ok = 0;
      foreach (epochs[i])
      if (rec.ring_next === RING_OFS_W'(wrap_ofs(last_next[c], epochs[i].size))) next_ok = 1;
      if (epochs.size() == 1 && last_next[c] >= epochs[0].size) n_next_cut++;
      next_expected = wrap_ofs(last_next[c], epochs[epochs.size()-1].size);
      if (!next_ok)
        fail($sformatf(
             "carrier %0d seq %0d: RING_NEXT %0d, expected %0d",
             c,
             job.seq,
             rec.ring_next,
             next_expected
             ));
      if (rec.llr_length !== ((status == STATUS_DETECTED) ? 16'(job.bytes) : 16'd0))
        fail($sformatf("carrier %0d seq %0d: length %0d", c, job.seq, rec.llr_length));

      // Bytes are read only where no burst allocated before a ring change
      // could still write, because those may land anywhere in the new ring.
      bytes_stable = !llr_changed_in(c, longint'(job.hdr_time) - CHANGE_MARGIN, longint'(now)) &&
          in_flight_until[c] + CHANGE_MARGIN < longint'(job.hdr_time);
      if (status == STATUS_DETECTED && bytes_stable) begin
        int bad;
        if (llr_hist[c].size() > 1) n_llr_placed++;
        bad = 0;
        for (int i = 0; i < job.alloc_bytes; i++) begin
          longint unsigned addr;
          addr = job.ring_base + (job.offset + i) % job.ring_size;
          if (mem.read8(addr) !== job.llr_byte(i)) bad++;
        end
        if (bad != 0) fail($sformatf("carrier %0d seq %0d: %0d LLR bytes differ", c, job.seq, bad));
      end else if (status == STATUS_DETECTED && llr_size_fixed(c)) begin
        // With LLR_SIZE never changed, every placement the interface allows
        // puts a word at its own offset under one of the bases that held.
        int bad;
        n_llr_split++;
        llr_epochs_in(c, longint'(job.hdr_time) - CHANGE_MARGIN, longint'(now), epochs);
        bad = 0;
        for (int w = 0; w < job.alloc_bytes / 8; w++) begin
          bit found;
          found = 0;
          foreach (epochs[e]) begin
            bit same;
            same = 1;
            for (int i = 0; i < 8; i++)
            if (mem.read8(
                    epochs[e].base + (job.offset + 8 * w + i) % job.ring_size
                ) !== job.llr_byte(
                    8 * w + i
                ))
              same = 0;
            if (same) found = 1;
          end
          if (!found) bad++;
        end
        if (bad != 0)
          fail($sformatf(
               "carrier %0d seq %0d: %0d LLR words in none of %0d rings",
               c,
               job.seq,
               bad,
               epochs.size()
               ));
      end
    endfunction
  endclass

endpackage
