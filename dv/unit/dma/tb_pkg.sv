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
      end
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
      if (job.drop_at == 0) return;
      if (ring.size == 0) return;
      used = (wr[c] - int'(ring.rd) + int'(ring.size)) % int'(ring.size);
      // space left is (rd - wr - 8) modulo size
      if (job.alloc_bytes > int'(ring.size) - used - 8) return;
      words = job.alloc_bytes;
      job.allocated = 1;
      job.offset = wr[c];
      wr[c] = (wr[c] + words) % int'(ring.size);
      job.ring_next = wr[c];
    endfunction

    function void check(record_t rec, axi_memory mem, bit rec_error);
      burst_job job;
      int c;
      status_t status;
      reason_t reason;
      bit err_seen;
      c = rec.carrier;
      if (expect_q[c].size() == 0) begin
        fail($sformatf("record of carrier %0d seq %0d without a ticket", c, rec.seq));
        return;
      end
      job = expect_q[c].pop_front();
      checked++;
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

      // LLR placement
      if (job.fate == FATE_DETECT && job.allocated) begin
        last_next[c] = job.ring_next;
        if (rec.llr_offset !== RING_OFS_W'(job.offset))
          fail($sformatf(
               "carrier %0d seq %0d: offset %0d, expected %0d",
               c,
               job.seq,
               rec.llr_offset,
               job.offset
               ));
      end else if (rec.llr_offset !== '0) begin
        fail($sformatf(
             "carrier %0d seq %0d: offset %0d without allocation", c, job.seq, rec.llr_offset));
      end
      if (rec.ring_next !== RING_OFS_W'(last_next[c]))
        fail($sformatf(
             "carrier %0d seq %0d: RING_NEXT %0d, expected %0d",
             c,
             job.seq,
             rec.ring_next,
             last_next[c]
             ));
      if (rec.llr_length !== ((status == STATUS_DETECTED) ? 16'(job.bytes) : 16'd0))
        fail($sformatf("carrier %0d seq %0d: length %0d", c, job.seq, rec.llr_length));
      if (status == STATUS_DETECTED) begin
        int bad;
        bad = 0;
        for (int i = 0; i < job.alloc_bytes; i++) begin
          longint unsigned addr;
          addr = job.ring_base + (job.offset + i) % job.ring_size;
          if (mem.read8(addr) !== job.llr_byte(i)) bad++;
        end
        if (bad != 0) fail($sformatf("carrier %0d seq %0d: %0d LLR bytes differ", c, job.seq, bad));
      end
    endfunction
  endclass

endpackage
