// Unit testbench of sd_dma.
module tb;
  import sd_pkg::*;
  import tb_pkg::*;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  llr_item_t [NUM_LANES-1:0] llr;
  dma_hdr_t [NUM_LANES-1:0] hdr;
  ticket_t ticket;
  outcome_t [NUM_LANES-1:0] miss;
  llr_ring_cfg_t [NUM_CARRIERS-1:0] llr_ring;
  rec_ring_cfg_t rec_ring;
  logic [NUM_CARRIERS-1:0][RING_OFS_W-1:0] llr_wr;
  logic [15:0] rec_wr;
  logic [NUM_CARRIERS-1:0] seq_busy;
  logic idle, rec_written, rec_ring_full, detected, dropped, bus_error;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid, awready = 1'b0;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast, wvalid, wready = 1'b0;
  logic [AXI_ID_W-1:0] bid = '0;
  logic [1:0] bresp = '0;
  logic bvalid = 1'b0;
  logic bready;

  sd_dma u_dma (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_llr          (llr),
      .i_hdr          (hdr),
      .i_ticket       (ticket),
      .i_miss         (miss),
      .i_llr_ring     (llr_ring),
      .i_rec_ring     (rec_ring),
      .o_llr_wr       (llr_wr),
      .o_rec_wr       (rec_wr),
      .o_seq_busy     (seq_busy),
      .o_idle         (idle),
      .o_rec_written  (rec_written),
      .o_rec_ring_full(rec_ring_full),
      .o_detected     (detected),
      .o_dropped      (dropped),
      .o_bus_error    (bus_error),
      .o_awid         (awid),
      .o_awaddr       (awaddr),
      .o_awlen        (awlen),
      .o_awsize       (awsize),
      .o_awburst      (awburst),
      .o_awcache      (awcache),
      .o_awprot       (awprot),
      .o_awvalid      (awvalid),
      .i_awready      (awready),
      .o_wdata        (wdata),
      .o_wstrb        (wstrb),
      .o_wlast        (wlast),
      .o_wvalid       (wvalid),
      .i_wready       (wready),
      .i_bid          (bid),
      .i_bresp        (bresp),
      .i_bvalid       (bvalid),
      .o_bready       (bready)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // TEST SETTINGS
  // ---------------------------------------------------------------------------
  axi_memory memory = new();
  dma_model model = new();
  longint unsigned cycle = 0;
  int unsigned seed = 1;
  int n_tickets = 400;
  int ticket_pct = 2;
  int miss_pct = 20;
  int issue_drop_pct = 5;
  int upstream_drop_pct = 5;
  int item_pct = 60;
  int sw_pct = 30;  // software reads a record
  int max_symbols = 300;
  int rec_size = 32;
  int llr_size_min = 2048;
  int llr_size_max = 8192;
  int carriers_mask = 16'hfeff;
  int w_stall_burst = 0;  // cycles of a long W stall, started at w_stall_at
  int w_stall_at = 0;
  int heavy_carrier = -1;
  int reset_at = -1;
  int rec_error_at = -1;
  bit directed_r3 = 0;
  bit directed_pipe = 0;
  bit sw_hold = 0;
  bit sw_follow = 0;  // software reads records where the bus wrote them
  int cut_every = 0;  // tickets between cuts with the block idle
  int llr_cut = 0;  // carriers whose LLR_SIZE is cut at each of those
  bit rec_cut = 0;
  bit stale_rd = 0;  // LLR_RD and REC_RD left as they were after a cut
  int cut_hold = 0;  // clocks software waits after a cut
  bit ring_move = 0;  // rings also move to a new base
  int run_cuts = 0;  // ring changes while traffic runs
  int run_gap = 2000;
  int base_flip = 0;  // mean clocks between LLR_BASE flips of a carrier
  int near_issue_min = 20;
  int n_llr_cut = 0, n_rec_cut = 0, n_llr_move = 0, n_rec_move = 0;  // cuts and moves
  int n_llr_change = 0, n_rec_change = 0;
  int cnt_full_stale = 0, n_rec_rd_stale = 0;
  int cnt_rec_written = 0, cnt_detected = 0, cnt_dropped = 0, cnt_bus_error = 0, cnt_ring_full = 0;
  int rec_errors_seen = 0;
  bit rec_error_armed = 0;
  bit plan_bank = 0;
  logic [SF_W-1:0] superframe = 0;

  // ---------------------------------------------------------------------------
  // AXI SLAVE
  // ---------------------------------------------------------------------------
  localparam longint unsigned LLR_REGION = 64'h1000_0000;  // carrier c owns the MB at c * 1 MB

  typedef struct {
    longint unsigned addr;
    int beats;
    bit err;
    bit rec;
  } aw_rec_t;
  aw_rec_t aw_q[$];
  aw_rec_t w_cur;
  int w_beat = 0;
  bit w_busy = 0;
  bit b_q[$];
  bit b_taken = 0;  // B handshake at the last rising edge
  bit b_rec_q[$];

  // record writes in bus order, and REC_WR values as they move
  typedef struct {
    longint unsigned addr;
    longint unsigned at;
    bit acked;
  } rec_write_t;
  rec_write_t rec_writes[$];
  int rec_wr_moves[$];
  longint unsigned rec_ack_times[$];
  logic [15:0] rec_wr_last = '0;
  logic [NUM_CARRIERS-1:0][RING_OFS_W-1:0] llr_wr_last = '0;
  logic [63:0] w_data_q[$];
  bit w_last_q[$];
  longint unsigned rec_err_addr[$];
  int w_stall_left = 0;

  // LLR_BASE flips and the AWs that follow them
  localparam int FLIP_LAGS = 16;
  localparam int NEAR_LAG = 1;  // clocks from an issue to its AW at the port
  longint unsigned flip_base[NUM_CARRIERS][2];
  bit flip_side[NUM_CARRIERS];
  longint unsigned flip_due[NUM_CARRIERS];
  int flip_lag[NUM_CARRIERS];  // clocks after a write response, 0 for any clock
  longint flip_at[NUM_CARRIERS];  // first clock the DUT sees the new base
  int n_flip[NUM_CARRIERS];
  int n_near[NUM_CARRIERS];
  int lag_new[FLIP_LAGS];  // AWs after an idle clock, by clocks since the flip and base
  int lag_old[FLIP_LAGS];
  bit flip_stop = 0;
  longint unsigned last_b = 0;
  bit aw_prev = 0;
  int n_aw = 0;
  int n_aw_llr = 0;

  always @(negedge clk) begin
    awready <= rst_n && ($urandom_range(99) >= memory.aw_stall_pct);
    wready  <= rst_n && w_stall_left == 0 && ($urandom_range(99) >= memory.w_stall_pct);
    if (w_stall_left > 0) w_stall_left--;
    // A response is replaced only after its handshake, because the DUT may
    // lower BREADY in the clock after one.
    if (!rst_n) begin
      bvalid <= 1'b0;
    end else if (!bvalid || b_taken) begin
      if (b_q.size() > 0 && $urandom_range(99) >= memory.b_stall_pct) begin
        bvalid <= 1'b1;
        bresp  <= b_q[0] ? ($urandom_range(1) ? 2'b10 : 2'b11) : 2'b00;
      end else begin
        bvalid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    b_taken = bvalid && bready;
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      b_rec_q.delete();
      w_data_q.delete();
      w_last_q.delete();
      w_busy = 0;
      rec_writes.delete();
      rec_wr_moves.delete();
      rec_ack_times.delete();
    end else begin
      if (awvalid && awready) begin
        aw_rec_t a;
        a.addr  = awaddr;
        a.beats = awlen + 1;
        a.rec   = awaddr < LLR_REGION;
        // every write inside a ring that may hold it
        if (a.rec) begin
          rec_write_t r;
          r.addr  = awaddr;
          r.at    = cycle;
          r.acked = 0;
          rec_writes.push_back(r);
          if (rec_ring.rd >= rec_ring.size) n_rec_rd_stale++;
          if (!model.rec_write_inside(awaddr, a.beats))
            model.fail($sformatf("record write at 0x%0h, %0d beats, off the ring", awaddr, a.beats
                       ));
        end else begin
          longint unsigned c;
          c = (awaddr - LLR_REGION) >> 20;
          n_aw_llr++;
          if (c >= NUM_CARRIERS)
            model.fail($sformatf("LLR write at 0x%0h outside every ring", awaddr));
          else if (!model.llr_write_inside(int'(c), awaddr, 8 * a.beats)) begin
            model.fail(
                $sformatf(
                "carrier %0d: LLR write at 0x%0h, %0d beats, outside its ring", c, awaddr, a.beats
                ));
            model.show_llr_rings(int'(c));
          end
        end
        if (awsize != 3'd3 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000 || awid != '0)
          model.fail("AW attributes");
        n_aw++;
        if ((awaddr % 4096) + 8 * (awlen + 1) > 4096)
          model.fail($sformatf("4 KB crossing: AW at 0x%0h, %0d beats", awaddr, awlen + 1));
        a.err = memory.decide_error(a.addr, a.beats, cycle);
        if (a.err && a.addr >= rec_ring.base && a.addr < rec_ring.base + 32 * rec_ring.size)
          rec_err_addr.push_back(a.addr);
        aw_q.push_back(a);
      end
      // AW lag after a flip, taken only where the address channel was idle
      if (base_flip > 0 && awvalid && !aw_prev && awaddr >= LLR_REGION) begin
        int c;
        longint lag;
        c   = int'((awaddr - LLR_REGION) >> 20);
        lag = (c < NUM_CARRIERS) ? longint'(cycle) - flip_at[c] : -1;
        if (lag >= 0 && lag < FLIP_LAGS && n_flip[c] > 0) begin
          bit on_new;
          on_new = awaddr >= flip_base[c][flip_side[c]]
              && awaddr < flip_base[c][flip_side[c]] + llr_ring[c].size;
          if (on_new) lag_new[lag]++;
          else lag_old[lag]++;
          if (lag == NEAR_LAG) n_near[c]++;
          if (lag == NEAR_LAG && $test$plusargs("flip_trace"))
            $display(
                "%0t: carrier %0d AW at 0x%0h, %0d beats, %0d clock after a flip, %s base",
                $time,
                c,
                awaddr,
                awlen + 1,
                lag,
                on_new ? "new" : "old"
            );
        end
      end
      aw_prev = awvalid;
      if (bvalid && bready) begin
        last_b = cycle;
        void'(b_q.pop_front());
        if (b_rec_q.pop_front()) begin
          foreach (rec_writes[i])
          if (!rec_writes[i].acked) begin
            rec_writes[i].acked = 1;
            break;
          end
          rec_ack_times.push_back(cycle);
        end
      end
      if (wvalid && wready) begin
        if (wstrb != 8'hff) model.fail("partial strobe");
        w_data_q.push_back(wdata);
        w_last_q.push_back(wlast);
      end
      // W may lead AW: beats wait here for their address
      forever begin
        if (!w_busy && aw_q.size() > 0 && w_data_q.size() > 0) begin
          w_cur  = aw_q.pop_front();
          w_busy = 1;
          w_beat = 0;
        end
        if (!w_busy || w_data_q.size() == 0) break;
        begin
          logic [63:0] data;
          bit last;
          data = w_data_q.pop_front();
          last = w_last_q.pop_front();
          if (!w_cur.err)
            for (int k = 0; k < 8; k++) memory.mem[w_cur.addr+8*w_beat+k] = data[8*k+:8];
          w_beat++;
          if ((w_beat == w_cur.beats) != last) model.fail("WLAST position");
          if (w_beat == w_cur.beats) begin
            w_busy = 0;
            b_q.push_back(w_cur.err);
            b_rec_q.push_back(w_cur.rec);
          end
        end
      end
      if (rec_written) cnt_rec_written++;
      if (detected) cnt_detected++;
      if (dropped) cnt_dropped++;
      if (bus_error) cnt_bus_error++;
      if (rec_ring_full) cnt_ring_full++;
      if (rec_ring_full && rec_ring.rd >= rec_ring.size) cnt_full_stale++;
    end
  end

  // REC_WR moves once per acknowledged record, LLR_WR once per allocation.
  // Sampled just after the clock edge, so software at the falling edge finds
  // the move already noted.
  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      if (rec_wr !== rec_wr_last) begin
        if (rec_ack_times.size() == 0)
          model.fail($sformatf(
                     "REC_WR moved from %0d to %0d with no record acked", rec_wr_last, rec_wr));
        else begin
          void'(rec_ack_times.pop_front());
          rec_wr_moves.push_back(int'(rec_wr));
        end
      end
      if (rec_ack_times.size() > 0 && cycle - rec_ack_times[0] > 16) begin
        model.fail("REC_WR did not move after a record's acknowledgement");
        void'(rec_ack_times.pop_front());
      end
      for (int c = 0; c < NUM_CARRIERS; c++)
      if (llr_wr[c] !== llr_wr_last[c]) model.llr_moves[c].push_back(int'(llr_wr[c]));
    end
    rec_wr_last = rec_wr;
    llr_wr_last = llr_wr;
  end

  // ---------------------------------------------------------------------------
  // PLAN AND LANES
  // ---------------------------------------------------------------------------
  seq_t next_seq[NUM_CARRIERS];
  burst_job lane_jobs[NUM_CARRIERS][$];
  int item_idx[NUM_CARRIERS];
  longint unsigned last_item[NUM_CARRIERS];
  longint unsigned last_rd_write[NUM_CARRIERS];
  longint unsigned last_header[NUM_CARRIERS];
  int issued = 0;
  int hold_outcome = 0;  // directed cases keep lanes quiet

  function automatic burst_job new_job(int c, bit opened, reason_t why);
    burst_job job = new();
    job.carrier = c;
    job.seq = next_seq[c];
    next_seq[c]++;
    job.superframe = superframe;
    job.entry = ENTRY_W'($urandom);
    job.bank = plan_bank;
    job.drop_at = -1;
    job.fate = opened ? FATE_DETECT : FATE_ISSUE_DROP;
    job.issue_reason = why;
    job.end_time = cycle;
    return job;
  endfunction

  function automatic void make_detection(burst_job job);
    int uw;
    job.modulation = mod_t'($urandom_range(2));
    job.llr6 = $urandom_range(1);
    if (heavy_carrier >= 0) begin
      if (job.carrier == heavy_carrier) begin
        job.modulation = MOD_8PSK;
        job.llr6 = 1;
      end
    end
    job.uw_length = uw_len_t'($urandom_range(2));
    uw = uw_symbols(job.uw_length);
    job.symbols = $urandom_range(32, max_symbols);
    if (heavy_carrier >= 0) job.symbols = (job.carrier == heavy_carrier) ? max_symbols : 32;
    job.length_m1 = job.symbols + uw - 1;
    if ($urandom_range(99) < upstream_drop_pct) job.drop_at = $urandom_range(job.symbols - 1);
    job.hdr = '0;
    job.hdr.freq = 16'($urandom);
    job.hdr.phase = 16'($urandom);
    job.hdr.phase_payload = 16'($urandom);
    job.hdr.timing = 16'($urandom);
    job.hdr.amplitude = 16'($urandom);
    job.hdr.snr_db = 16'($urandom);
    job.hdr.metric = 16'($urandom);
    job.hdr.start_offset = 16'($urandom);
    job.make_llrs();
  endfunction

  // Ticket in this clock, deciding its fate from the busy bit of this clock
  task automatic issue_ticket(int c, bit other_drop, bit force_miss);
    burst_job job;
    bit opened;
    reason_t why;
    opened = !seq_busy[c] && !other_drop;
    why = other_drop ? reason_t'($urandom_range(1, 2)) :
        seq_busy[c] ? REASON_QUEUE_FULL : REASON_NONE;
    job = new_job(c, opened, why);
    if (seq_busy[c]) begin
      job.fate = FATE_RUN;
      job.superframe = 0;
      job.entry = 0;
      job.bank = 0;
    end
    ticket.valid = 1'b1;
    ticket.carrier = carrier_t'(c);
    ticket.seq = job.seq;
    ticket.superframe = superframe;
    ticket.entry = job.entry;
    ticket.bank = plan_bank;
    ticket.dropped = !opened;
    ticket.reason = why;
    if (job.fate == FATE_RUN) begin
      ticket.superframe = superframe;
      ticket.bank = plan_bank;
    end
    if (opened) begin
      if (force_miss || $urandom_range(99) < miss_pct) job.fate = FATE_MISS;
      else make_detection(job);
      lane_jobs[c].push_back(job);
    end
    model.expect_q[c].push_back(job);
    issued++;
  endtask

  function automatic bit carrier_ok(int c);
    return carriers_mask[c] && c != UNUSED_CARRIER;
  endfunction

  // One lane action per clock: a miss or an LLR item
  task automatic lane_step(int lane);
    int order [LANE_CHANNELS];
    int start;
    miss[lane] = '0;
    llr[lane]  = '0;
    if (hold_outcome > 0) return;
    if ($urandom_range(99) >= item_pct) return;
    start = $urandom_range(LANE_CHANNELS - 1);
    for (int k = 0; k < LANE_CHANNELS; k++) begin
      int c;
      burst_job job;
      c = lane * LANE_CHANNELS + (start + k) % LANE_CHANNELS;
      if (lane_jobs[c].size() == 0) continue;
      if (cycle - last_item[c] < 2) continue;
      job = lane_jobs[c][0];
      if (job.fate == FATE_MISS) begin
        miss[lane].valid = 1'b1;
        miss[lane].carrier = carrier_t'(c);
        miss[lane].seq = job.seq;
        miss[lane].status = STATUS_MISSED;
        miss[lane].reason = REASON_NONE;
        job.end_time = cycle;
        void'(lane_jobs[c].pop_front());
        last_item[c] = cycle;
        return;
      end
      if (item_idx[c] == 0) begin
        // ring settings stay still around a header
        if (cycle - last_rd_write[c] < 8) continue;
        hdr[lane].freq = job.hdr.freq;
        hdr[lane].phase = job.hdr.phase;
        hdr[lane].timing = job.hdr.timing;
        hdr[lane].amplitude = job.hdr.amplitude;
        hdr[lane].snr_db = job.hdr.snr_db;
        hdr[lane].metric = job.hdr.metric;
        hdr[lane].start_offset = job.hdr.start_offset;
        hdr[lane].desc.seq = job.seq;
        hdr[lane].desc.modulation = job.modulation;
        hdr[lane].desc.length_m1 = LEN_M1_W'(job.length_m1);
        hdr[lane].desc.uw_length = job.uw_length;
        hdr[lane].desc.llr6 = job.llr6;
        model.header(job, llr_ring[c], cycle);
        last_header[c] = cycle;
      end
      llr[lane].valid   = 1'b1;
      llr[lane].carrier = carrier_t'(c);
      llr[lane].first   = item_idx[c] == 0;
      if (job.drop_at == item_idx[c]) begin
        llr[lane].dropped = 1'b1;
        llr[lane].last = 1'b1;
        llr[lane].count = 2'd0;
        item_idx[c] = 0;
        job.end_time = cycle;
        void'(lane_jobs[c].pop_front());
      end else begin
        logic [3*LLR_W-1:0] data;
        int b;
        b = job.bits();
        data = '0;
        for (int i = 0; i < b; i++) data[LLR_W*i+:LLR_W] = job.llrs[item_idx[c]*b+i];
        llr[lane].count = 2'(b);
        llr[lane].llr   = data;
        llr[lane].last  = item_idx[c] == job.symbols - 1;
        if (item_idx[c] == job.symbols - 1) begin
          item_idx[c]  = 0;
          job.end_time = cycle;
          void'(lane_jobs[c].pop_front());
        end else begin
          item_idx[c]++;
        end
      end
      last_item[c] = cycle;
      return;
    end
  endtask

  // ---------------------------------------------------------------------------
  // SOFTWARE
  // ---------------------------------------------------------------------------
  int sw_rd = 0;

  // Software reads record slot sw_rd once REC_WR has moved past it, or with
  // sw_follow the next record the bus wrote, wherever that lies.
  task automatic software_step();
    record_t rec;
    longint unsigned addr;
    bit rec_err;
    int index;
    rec_write_t written;
    int wr_after;
    bit written_next;
    written_next = rec_writes.size() > 0 && rec_wr_moves.size() > 0 && rec_writes[0].acked;
    if (sw_follow) begin
      if (sw_hold || !written_next || $urandom_range(99) >= sw_pct) return;
      addr = rec_writes[0].addr;
    end else begin
      index = wrap_ofs(sw_rd, rec_ring.size);
      if (sw_hold || wrap_ofs(rec_wr, rec_ring.size) == index || $urandom_range(99) >= sw_pct)
        return;
      addr = rec_ring.base + 32 * index;
      // the acknowledgement and REC_WR move may be seen a clock after REC_WR
      for (int k = 0; k < 4; k++)
      if (rec_writes.size() == 0 || !rec_writes[0].acked || rec_wr_moves.size() == 0)
        @(negedge clk);
    end
    if (rec_writes.size() == 0 || rec_wr_moves.size() == 0) begin
      model.fail($sformatf("REC_WR %0d passed slot %0d with no record written", rec_wr, index));
      written.addr = addr;
      written.at = cycle;
      wr_after = int'(rec_wr);
    end else begin
      written  = rec_writes.pop_front();
      wr_after = rec_wr_moves.pop_front();
    end
    rec_err = 0;
    foreach (rec_err_addr[i]) if (rec_err_addr[i] == addr) rec_err = 1;
    if (rec_err) begin
      // the lost record belongs to the only carrier in this test
      rec_errors_seen++;
      rec_err_addr.delete();
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (model.expect_q[c].size() > 0) begin
          record_t fake;
          fake = '0;
          fake.carrier = carrier_t'(c);
          fake.seq = model.expect_q[c][0].seq;
          $display("record write error: carrier %0d seq %0d", c, fake.seq);
          model.check(fake, memory, 1, written.addr, written.at, wr_after, cycle);
          break;
        end
      end
    end else begin
      for (int w = 0; w < 4; w++) rec[64*w+:64] = memory.read64(addr + 8 * w);
      if (rec.carrier >= NUM_CARRIERS) model.fail("record carrier");
      else begin
        // LLR_RD follows RING_NEXT, but not next to a header of the carrier
        while (cycle - last_header[rec.carrier] < 8) @(negedge clk);
        model.check(rec, memory, 0, written.addr, written.at, wr_after, cycle);
        llr_ring[rec.carrier].rd   = rec.ring_next;
        last_rd_write[rec.carrier] = cycle;
      end
    end
    if (sw_follow) sw_rd = wr_after;
    else sw_rd = (index + 1) % rec_ring.size;
    rec_ring.rd = 16'(sw_rd);
  endtask

  // ---------------------------------------------------------------------------
  // SETUP
  // ---------------------------------------------------------------------------
  task automatic configure();
    longint unsigned base;
    base = 64'h1000_0000;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      int size;
      size = 8 * $urandom_range(llr_size_min / 8, llr_size_max / 8);
      // some rings start just below a 4 KB boundary
      llr_ring[c].base = AXI_ADDR_W'(base + ((c % 3 == 0) ? 4096 - 8 * $urandom_range(1, 20) : 0));
      llr_ring[c].size = RING_OFS_W'(size);
      llr_ring[c].rd = '0;
      base += 64'h10_0000;
    end
    if (base_flip > 0) place_flip_rings();
    rec_ring.base = 32'h0800_0000 + 32'(4096 - 32 * 3);
    rec_ring.size = 16'(rec_size);
    rec_ring.rd   = '0;
    memory.err_lo = 64'h1000_0000;
    memory.err_hi = 64'h2000_0000;
  endtask

  // the model's record of the rings starts from these settings
  task automatic note_rings();
    for (int c = 0; c < NUM_CARRIERS; c++)
      model.llr_change(c, llr_ring[c].base, int'(llr_ring[c].size), cycle);
    model.rec_change(rec_ring.base, int'(rec_ring.size), issued, cycle);
  endtask

  task automatic restart_model();
    model.reset();
    memory.clear();
    foreach (next_seq[c]) begin
      next_seq[c] = 0;
      lane_jobs[c].delete();
      item_idx[c] = 0;
      last_item[c] = 0;
      last_rd_write[c] = 0;
      last_header[c] = 0;
    end
    rec_err_addr.delete();
    rec_writes.delete();
    rec_wr_moves.delete();
    rec_ack_times.delete();
    sw_rd = 0;
    cnt_rec_written = 0;
    cnt_detected = 0;
    cnt_dropped = 0;
    cnt_bus_error = 0;
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED CASES FROM THE MODEL CHECKS
  // ---------------------------------------------------------------------------
  // Sticky run: queue 10..13 full, 14 joins a run, record 10 leaves, then 15
  // and 16 must join the run behind 14 (review finding R3). 14 and 16 come
  // dropped for a plan reason, which their run records replace by queue full.
  task automatic run_r3();
    int c;
    c = 5;
    sw_hold = 0;
    hold_outcome = 1;
    // tickets 0..9 complete first
    for (int k = 0; k < 10; k++) begin
      @(negedge clk);
      ticket = '0;
      issue_ticket(c, 1, 0);
      @(negedge clk);
      ticket = '0;
      repeat (30) @(negedge clk);
    end
    // 10..13 open and wait for their windows
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      issue_ticket(c, 0, 1);
    end
    @(negedge clk);
    ticket = '0;
    if (!seq_busy[c]) model.fail("busy not set by a full queue");
    // 14 joins a run, the plan switches
    issue_ticket(c, 1, 0);
    @(negedge clk);
    ticket = '0;
    plan_bank = !plan_bank;
    superframe++;
    // miss of 10 only, so record 10 leaves and the queue has room
    hold_outcome = 0;
    item_pct = 100;
    wait (lane_jobs[c].size() == 3);
    hold_outcome = 1;
    repeat (40) @(negedge clk);
    if (!seq_busy[c]) model.fail("run not sticky: busy low while the run is pending");
    issue_ticket(c, 0, 0);
    @(negedge clk);
    issue_ticket(c, 1, 0);
    @(negedge clk);
    ticket = '0;
    hold_outcome = 0;
  endtask

  // Records of one carrier back to back with mixed allocation: RING_NEXT of a
  // record without allocation comes from the record before it.
  task automatic run_pipe();
    int c;
    c = 2;
    hold_outcome = 1;
    sw_hold = 1;
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      issue_ticket(c, k == 1, k == 2);
    end
    @(negedge clk);
    ticket = '0;
    hold_outcome = 0;
    item_pct = 100;
    repeat (3000) @(negedge clk);
    sw_hold = 0;
  endtask

  // ---------------------------------------------------------------------------
  // RING CUTS
  // ---------------------------------------------------------------------------
  function automatic longint unsigned new_llr_base(int c);
    return LLR_REGION + 64'h10_0000 * c + 4096 * $urandom_range(1, 200) - 8 * $urandom_range(0, 20);
  endfunction

  function automatic longint unsigned new_rec_base();
    return 64'h0800_0000 + 4096 * $urandom_range(1, 200) - 32 * $urandom_range(0, 3);
  endfunction

  task automatic set_llr_ring(int c, longint unsigned base, int size);
    if (base != llr_ring[c].base) n_llr_move++;
    n_llr_change++;
    llr_ring[c].base = AXI_ADDR_W'(base);
    llr_ring[c].size = RING_OFS_W'(size);
    last_rd_write[c] = cycle;
    model.llr_change(c, base, size, cycle);
  endtask

  task automatic set_rec_ring(longint unsigned base, int size);
    if (base != rec_ring.base) n_rec_move++;
    n_rec_change++;
    rec_ring.base = AXI_ADDR_W'(base);
    rec_ring.size = 16'(size);
    model.rec_change(base, size, issued, cycle);
  endtask

  // Two bases per carrier, each with a 4 KB boundary inside the ring at a
  // different offset, so that a chunk cut for one base crosses under the other.
  task automatic place_flip_rings();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      int span;
      int below;
      int other;
      longint unsigned base;
      span  = ((llr_ring[c].size < 4096) ? int'(llr_ring[c].size) : 4096) / 8;
      below = $urandom_range(1, span - 1);
      do other = $urandom_range(1, span - 1); while (other == below);
      base = LLR_REGION + 64'h10_0000 * c + 4096 * $urandom_range(1, 8) - 8 * below;
      flip_base[c][0] = base;
      flip_base[c][1] = base + 4096 + 8 * (below - other);
      flip_side[c] = 0;
      flip_due[c] = $urandom_range(base_flip / 2, 3 * base_flip / 2);
      flip_lag[c] = 0;
      flip_at[c] = -1;
      llr_ring[c].base = AXI_ADDR_W'(base);
    end
  endtask

  // A due carrier flips in any clock, or a chosen number of clocks after a
  // write response, because a waiting chunk is issued then.
  task automatic base_flip_step();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (!carrier_ok(c) || cycle < flip_due[c]) continue;
      if (flip_lag[c] > 0 && !(last_b >= flip_due[c] && cycle - last_b == flip_lag[c])) continue;
      if (cycle - last_header[c] < 8) continue;
      flip_side[c] = !flip_side[c];
      set_llr_ring(c, flip_base[c][flip_side[c]], int'(llr_ring[c].size));
      flip_at[c] = longint'(cycle);
      n_flip[c]++;
      flip_due[c] = cycle + $urandom_range(base_flip / 2, 3 * base_flip / 2);
      case ($urandom_range(
          3
      ))
        0: flip_lag[c] = 0;
        1: flip_lag[c] = $urandom_range(2, 5);
        default: flip_lag[c] = 1;
      endcase
    end
  endtask

  function automatic void check_pointers(string when);
    for (int c = 0; c < NUM_CARRIERS; c++)
    if (llr_wr[c] !== RING_OFS_W'(model.wr[c]))
      model.fail($sformatf(
                 "LLR_WR of carrier %0d reads %0d %s, expected %0d", c, llr_wr[c], when, model.wr[c]
                 ));
    if (rec_wr !== 16'(model.rec_chain))
      model.fail($sformatf("REC_WR reads %0d %s, expected %0d", rec_wr, when, model.rec_chain));
  endfunction

  // Cut with the block idle: no ticket open, every record written and read.
  // LLR_SIZE of chosen carriers and REC_SIZE go to or below their write
  // pointers, and software then sets the read pointers unless they stay stale.
  task automatic idle_cut(output bit done);
    int waited;
    int cut[$];
    int rec_size_new;
    done   = 0;
    waited = 0;
    forever begin
      bit empty;
      empty = 1;
      foreach (model.expect_q[c]) if (model.expect_q[c].size() != 0) empty = 0;
      if (empty && idle) break;
      @(negedge clk);
      waited++;
      if (waited > 400000) begin
        model.fail("ring cut: the block did not drain");
        return;
      end
    end
    repeat (4) @(negedge clk);
    if (!idle) model.fail("o_idle low with every record read");
    check_pointers("before the cut");

    // Carriers with room to cut at or below LLR_WR. Rings cut to under half
    // their least size grow back, so that traffic keeps flowing.
    for (int c = 0; c < NUM_CARRIERS; c++) if (carrier_ok(c) && model.wr[c] >= 72) cut.push_back(c);
    cut.shuffle();
    while (cut.size() > llr_cut) void'(cut.pop_back());
    if (llr_cut > 0)
      for (int c = 0; c < NUM_CARRIERS; c++)
        if (carrier_ok(c) && !(c inside {cut}) && llr_ring[c].size < llr_size_min / 2)
          cut.push_back(c);
    if (rec_cut && rec_ring.size < 8) rec_size_new = $urandom_range(16, rec_size);
    else if (rec_cut && rec_wr >= 2) rec_size_new = $urandom_range(2, rec_wr);
    else rec_size_new = 0;
    if (cut.size() == 0 && rec_size_new == 0) return;

    foreach (cut[i]) begin
      int c;
      int size;
      c = cut[i];
      if (llr_ring[c].size < llr_size_min / 2)
        size = 8 * $urandom_range(llr_size_min / 8, llr_size_max / 8);
      else size = 8 * $urandom_range(8, model.wr[c] / 8);
      $display("%0t: idle change, carrier %0d LLR_SIZE %0d to %0d, LLR_WR %0d", $time, c,
               llr_ring[c].size, size, llr_wr[c]);
      if (size < llr_ring[c].size) n_llr_cut++;
      set_llr_ring(c, (ring_move && $urandom_range(1)) ? new_llr_base(c) : llr_ring[c].base, size);
    end
    if (rec_size_new != 0) begin
      $display("%0t: idle change, REC_SIZE %0d to %0d, REC_WR %0d", $time, rec_ring.size,
               rec_size_new, rec_wr);
      if (rec_size_new < rec_ring.size) n_rec_cut++;
      set_rec_ring((ring_move && $urandom_range(1)) ? new_rec_base() : rec_ring.base, rec_size_new);
    end

    // read pointers to where the block continues
    @(negedge clk);
    if (!stale_rd) begin
      foreach (cut[i]) begin
        int c;
        c = cut[i];
        llr_ring[c].rd = RING_OFS_W'(wrap_ofs(llr_wr[c], llr_ring[c].size));
        last_rd_write[c] = cycle;
      end
      if (rec_size_new != 0) begin
        sw_rd = wrap_ofs(rec_wr, rec_ring.size);
        rec_ring.rd = 16'(sw_rd);
      end
    end
    repeat (12) @(negedge clk);
    check_pointers("after the cut");
    if (cut_hold > 0)
      fork
        begin
          sw_hold = 1;
          repeat (cut_hold) @(negedge clk);
          sw_hold = 0;
        end
      join_none
    done = 1;
  endtask

  // Change while traffic runs: LLR_SIZE of one carrier or REC_SIZE, mostly
  // to or below the write pointer, sometimes back up, and with ring_move
  // half of the changes also move the base.
  task automatic run_change();
    if ($urandom_range(2) != 0) begin
      int c;
      int size;
      do c = $urandom_range(NUM_CARRIERS - 1); while (!carrier_ok(c));
      while (cycle - last_header[c] < 8) @(negedge clk);
      if (model.wr[c] >= 72 && $urandom_range(9) < 6) size = 8 * $urandom_range(8, model.wr[c] / 8);
      else size = 8 * $urandom_range(llr_size_min / 8, llr_size_max / 8);
      $display("%0t: run change, carrier %0d LLR_SIZE %0d to %0d, LLR_WR %0d", $time, c,
               llr_ring[c].size, size, llr_wr[c]);
      if (size < llr_ring[c].size) n_llr_cut++;
      set_llr_ring(c, (ring_move && $urandom_range(1)) ? new_llr_base(c) : llr_ring[c].base, size);
    end else begin
      int size;
      if (rec_wr >= 2 && $urandom_range(9) < 6) size = $urandom_range(2, rec_wr);
      else size = $urandom_range(8, rec_size);
      $display("%0t: run change, REC_SIZE %0d to %0d, REC_WR %0d", $time, rec_ring.size, size,
               rec_wr);
      if (size < rec_ring.size) n_rec_cut++;
      set_rec_ring((ring_move && $urandom_range(1)) ? new_rec_base() : rec_ring.base, size);
    end
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int timeout;
    int next_cut;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("tickets=%d", n_tickets));
    void'($value$plusargs("ticket_pct=%d", ticket_pct));
    void'($value$plusargs("miss_pct=%d", miss_pct));
    void'($value$plusargs("issue_drop_pct=%d", issue_drop_pct));
    void'($value$plusargs("upstream_drop_pct=%d", upstream_drop_pct));
    void'($value$plusargs("item_pct=%d", item_pct));
    void'($value$plusargs("sw_pct=%d", sw_pct));
    void'($value$plusargs("max_symbols=%d", max_symbols));
    void'($value$plusargs("rec_size=%d", rec_size));
    void'($value$plusargs("llr_size_min=%d", llr_size_min));
    void'($value$plusargs("llr_size_max=%d", llr_size_max));
    void'($value$plusargs("carriers=%h", carriers_mask));
    void'($value$plusargs("aw_stall=%d", memory.aw_stall_pct));
    void'($value$plusargs("w_stall=%d", memory.w_stall_pct));
    void'($value$plusargs("b_stall=%d", memory.b_stall_pct));
    void'($value$plusargs("err_pct=%d", memory.err_pct));
    void'($value$plusargs("w_stall_burst=%d", w_stall_burst));
    void'($value$plusargs("w_stall_at=%d", w_stall_at));
    void'($value$plusargs("heavy=%d", heavy_carrier));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("rec_error_at=%d", rec_error_at));
    void'($value$plusargs("cut_every=%d", cut_every));
    void'($value$plusargs("llr_cut=%d", llr_cut));
    void'($value$plusargs("cut_hold=%d", cut_hold));
    void'($value$plusargs("run_cuts=%d", run_cuts));
    void'($value$plusargs("run_gap=%d", run_gap));
    void'($value$plusargs("base_flip=%d", base_flip));
    void'($value$plusargs("near_issue_min=%d", near_issue_min));
    rec_cut = $test$plusargs("rec_cut");
    stale_rd = $test$plusargs("stale_rd");
    ring_move = $test$plusargs("ring_move");
    sw_follow = $test$plusargs("sw_follow") || run_cuts > 0;
    next_cut = cut_every;
    directed_r3 = $test$plusargs("r3");
    directed_pipe = $test$plusargs("pipe");
    model.allow_overflow = $test$plusargs("allow_overflow");
    process::self().srandom(seed);

    ticket = '0;
    miss = '0;
    llr = '0;
    hdr = '0;
    configure();
    restart_model();
    note_rings();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    fork
      begin : drivers
        forever begin
          @(negedge clk);
          if (rst_n) begin
            for (int lane = 0; lane < NUM_LANES; lane++) lane_step(lane);
          end
        end
      end
      begin : sw
        forever begin
          @(negedge clk);
          if (rst_n) software_step();
        end
      end
      begin : stall
        // periodic long W stall
        if (w_stall_burst > 0) begin
          forever begin
            repeat (w_stall_at) @(negedge clk);
            w_stall_left = w_stall_burst;
          end
        end
      end
      begin : plan
        if (directed_r3) run_r3();
        if (directed_pipe) run_pipe();
        while (issued < n_tickets) begin
          @(negedge clk);
          ticket = '0;
          if (reset_at >= 0 && issued == reset_at) begin
            // reset in mid-traffic, memory model and expectations with it
            reset_at = -1;
            rst_n = 1'b0;
            miss = '0;
            llr = '0;
            repeat (3) @(negedge clk);
            restart_model();
            configure();
            note_rings();
            @(negedge clk);
            rst_n = 1'b1;
            // access in the first clock after reset
            issue_ticket(1, 0, 0);
            continue;
          end
          if (cut_every > 0 && issued >= next_cut) begin
            bit done;
            idle_cut(done);
            next_cut = issued + (done ? $urandom_range(cut_every / 2, 3 * cut_every / 2) : 20);
            continue;
          end
          if (rec_error_at >= 0 && issued == rec_error_at) begin
            memory.rec_lo = rec_ring.base;
            memory.rec_hi = rec_ring.base + 32 * rec_ring.size;
            memory.err_on_record = memory.writes + 1;
            rec_error_at = -1;
            rec_error_armed = 1;
          end
          if ($urandom_range(99) < ticket_pct) begin
            int c;
            do c = $urandom_range(NUM_CARRIERS - 1); while (!carrier_ok(c));
            if ($urandom_range(999) < 3) begin
              plan_bank = !plan_bank;
              superframe++;
            end
            issue_ticket(c, $urandom_range(99) < issue_drop_pct, 0);
          end
        end
        @(negedge clk);
        ticket = '0;
      end
    join_none

    // A thread of its own only when used, so that other tests keep their stimulus
    if (run_cuts > 0)
      fork
        begin : ring_changes
          for (int n = 0; n < run_cuts; n++) begin
            repeat ($urandom_range(run_gap / 2, 3 * run_gap / 2)) @(negedge clk);
            if (issued >= n_tickets) break;
            run_change();
          end
        end
      join_none

    if (base_flip > 0)
      fork
        begin : base_flips
          while (!flip_stop) begin
            @(negedge clk);
            if (rst_n) base_flip_step();
          end
        end
      join_none

    // drain: every ticket recorded and the block idle
    wait (issued >= n_tickets);
    timeout = 0;
    forever begin
      bit empty;
      @(negedge clk);
      empty = 1;
      foreach (model.expect_q[c]) if (model.expect_q[c].size() != 0) empty = 0;
      if (empty && idle) break;
      timeout++;
      if (timeout > 400000) begin
        if (empty) model.fail("o_idle low with every record read");
        foreach (model.expect_q[c])
        if (model.expect_q[c].size() != 0)
          $display(
              "carrier %0d: %0d records missing, next seq %0d",
              c,
              model.expect_q[c].size(),
              model.expect_q[c][0].seq
          );
        model.fail("watchdog: records did not drain");
        break;
      end
    end
    flip_stop = 1;
    repeat (20) @(negedge clk);

    // counters and pointers
    if (cnt_rec_written != model.checked)
      model.fail($sformatf("rec_written %0d, records %0d", cnt_rec_written, model.checked));
    if (cnt_detected != model.n_detected)
      model.fail($sformatf("detected pulses %0d, expected %0d", cnt_detected, model.n_detected));
    if (cnt_dropped != model.n_dropped)
      model.fail($sformatf("dropped pulses %0d, expected %0d", cnt_dropped, model.n_dropped));
    if (cnt_bus_error != memory.errors)
      model.fail($sformatf("bus_error pulses %0d, slave errors %0d", cnt_bus_error, memory.errors));
    check_pointers("at the end");
    if (rec_wr !== 16'(sw_rd)) model.fail("REC_WR");
    for (int c = 0; c < NUM_CARRIERS; c++)
    if (model.llr_moves[c].size() != 0)
      model.fail(
          $sformatf(
          "LLR_WR of carrier %0d moved %0d times with no allocation", c, model.llr_moves[c].size()
          ));
    if (rec_writes.size() != 0 || rec_wr_moves.size() != 0)
      model.fail($sformatf(
                 "%0d record writes and %0d REC_WR moves left unread",
                 rec_writes.size(),
                 rec_wr_moves.size()
                 ));
    if ($test$plusargs("expect_llr_cut") && model.n_llr_wrap == 0)
      model.fail("no allocation at 0 after LLR_SIZE was cut at or below LLR_WR");
    if ($test$plusargs("expect_llr_cut") && model.n_next_cut == 0)
      model.fail("no RING_NEXT read 0 after a cut");
    if ($test$plusargs("expect_rec_cut") && model.n_rec_wrap == 0)
      model.fail("no record at slot 0 after REC_SIZE was cut at or below REC_WR");
    if ($test$plusargs("expect_stale") && (model.n_llr_rd_stale == 0 || model.n_space_stale == 0))
      model.fail("no allocation or no space drop with LLR_RD stale at or beyond LLR_SIZE");
    if ($test$plusargs("expect_stale") && cnt_full_stale == 0)
      model.fail("record ring never full with REC_RD stale at or beyond REC_SIZE");
    if ($test$plusargs("expect_changes") && (model.n_llr_placed == 0 || model.n_rec_across == 0))
      model.fail("no allocation placed after a change or no record selected around one");
    if (rec_error_armed && rec_errors_seen != 1)
      model.fail($sformatf("%0d lost records, expected 1", rec_errors_seen));
    if ($test$plusargs("expect_full") && cnt_ring_full == 0) model.fail("record ring never full");
    if ($test$plusargs("expect_overflow") && model.n_reason[REASON_LLR_OVERFLOW] == 0)
      model.fail("no LLR overflow");
    if ($test$plusargs("expect_space") && model.n_reason[REASON_LLR_SPACE] == 0)
      model.fail("no LLR space drop");
    if ($test$plusargs("expect_bus") && model.n_reason[REASON_BUS_ERROR] == 0)
      model.fail("no bus error drop");
    if ($test$plusargs("expect_run") && model.n_reason[REASON_QUEUE_FULL] == 0)
      model.fail("no drop run");
    if (heavy_carrier >= 0) begin
      // only the heavy carrier may lose bursts to the stall
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (c != heavy_carrier && model.overflow_of[c] != 0)
          model.fail($sformatf("carrier %0d lost bursts to the stall", c));
        if (carrier_ok(c) && model.detected_of[c] == 0)
          model.fail($sformatf("carrier %0d detected nothing", c));
      end
      if (model.overflow_of[heavy_carrier] == 0) model.fail("heavy carrier kept every burst");
    end

    $display(
        "records %0d: detected %0d missed %0d dropped %0d (queue full %0d, space %0d, overflow %0d, ring %0d, bus %0d), ring full %0d, cycles %0d",
        model.checked, model.n_detected, model.n_missed, model.n_dropped,
        model.n_reason[REASON_QUEUE_FULL], model.n_reason[REASON_LLR_SPACE],
        model.n_reason[REASON_LLR_OVERFLOW], model.n_reason[REASON_RING_OVERFLOW],
        model.n_reason[REASON_BUS_ERROR], cnt_ring_full, cycle);
    if (n_llr_change + n_rec_change > 0) begin
      $display("ring changes: LLR %0d (cut %0d, moved %0d), REC %0d (cut %0d, moved %0d)",
               n_llr_change, n_llr_cut, n_llr_move, n_rec_change, n_rec_cut, n_rec_move);
      $display("LLR: at 0 after a cut %0d, with LLR_RD stale %0d, space drops with it stale %0d",
               model.n_llr_wrap, model.n_llr_rd_stale, model.n_space_stale);
      $display("LLR: RING_NEXT read 0 %0d, placed after a change %0d, across a change %0d",
               model.n_next_cut, model.n_llr_placed, model.n_llr_unplaced);
      $display("REC: slot 0 after a cut %0d, written with REC_RD stale %0d, full with it stale %0d",
               model.n_rec_wrap, n_rec_rd_stale, cnt_full_stale);
      $display("REC: selected around a change %0d", model.n_rec_across);
    end
    if (base_flip > 0) begin
      string lags_new;
      string lags_old;
      int flips;
      int near;
      flips = 0;
      near = 0;
      lags_new = "";
      lags_old = "";
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        if (!carrier_ok(c)) continue;
        $display(
            "carrier %0d: bases 0x%0h and 0x%0h, size %0d, %0d flips, %0d AWs %0d clock after", c,
            flip_base[c][0], flip_base[c][1], llr_ring[c].size, n_flip[c], n_near[c], NEAR_LAG);
        flips += n_flip[c];
        near += n_near[c];
        if (n_flip[c] == 0) model.fail($sformatf("carrier %0d: LLR_BASE never flipped", c));
        if (n_near[c] == 0)
          model.fail($sformatf("carrier %0d: no AW %0d clock after a flip", c, NEAR_LAG));
      end
      for (int k = 0; k < FLIP_LAGS; k++) begin
        lags_new = {lags_new, $sformatf(" %0d", lag_new[k])};
        lags_old = {lags_old, $sformatf(" %0d", lag_old[k])};
      end
      $display("AWs checked against the 4 KB rule %0d (LLR %0d), LLR_BASE flips %0d", n_aw,
               n_aw_llr, flips);
      $display("AWs after an idle clock, 0 to %0d clocks after the flip, new base:%s",
               FLIP_LAGS - 1, lags_new);
      $display("AWs after an idle clock, 0 to %0d clocks after the flip, old base:%s",
               FLIP_LAGS - 1, lags_old);
      $display("AWs %0d clock after a flip %0d, bursts checked in either ring %0d", NEAR_LAG, near,
               model.n_llr_split);
      if (near < near_issue_min)
        model.fail(
            $sformatf(
            "%0d AWs %0d clock after a flip, at least %0d needed", near, NEAR_LAG, near_issue_min));
    end
    if (model.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", model.errors);
    $finish;
  end

  always @(posedge clk)
    if ($test$plusargs("trace") && rst_n)
      for (int l = 0; l < 2; l++)
        if (llr[l].valid)
          $display(
              "%0t lane %0d c %0d first %0d last %0d drop %0d cnt %0d",
              $time,
              l,
              llr[l].carrier,
              llr[l].first,
              llr[l].last,
              llr[l].dropped,
              llr[l].count
          );

  // cycle watchdog
  initial begin
    int limit;
    limit = 3000000;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("TEST FAILED: cycle watchdog");
    $fatal(1, "watchdog");
  end

endmodule
