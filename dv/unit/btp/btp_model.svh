typedef struct {
  int unsigned sf;
  int entry;
  bit bank;
  bit error;  // counted as a plan error when it reaches the head
  mod_t modulation;
  int length;
  int uw_index;
  uw_len_t uw_length;
  int aperture;
  carrier_cfg_t cfg;
  longint t_open;
  longint t_start;
  longint t_end;
  longint need;
  longint lowered;
  bit payload_bad;
} model_entry_t;

typedef struct {
  longint need;
  bit detected;
  int unsigned seq;
} model_burst_t;

typedef struct {
  bit valid;
  longint start;
  bit bank;
} model_sf_t;

class btp_model;
  int unsigned lead;

  // mirror of the banks and the UW table
  logic [63:0] plan[2][PLAN_DEPTH];
  segment_t seg[2][NUM_CARRIERS];
  carrier_cfg_t cfg[2][NUM_CARRIERS];
  uw_entry_t uw[UW_ENTRIES];

  // superframe registers
  bit run_prev;
  bit pending;
  bit cur_bank;
  bit dec_bank;
  int unsigned cur_sf;
  int unsigned dec_sf;
  bit lead_on;
  longint lead_start;
  bit gap_on;
  longint gap_next;
  bit announced;
  bit wait_on;
  longint wait_until;
  bit switched;
  model_sf_t table_sf[int unsigned];

  // carriers
  model_entry_t queue[NUM_CARRIERS][$];
  int unsigned seq[NUM_CARRIERS];
  longint last_end[NUM_CARRIERS];
  carrier_cfg_t chain[NUM_CARRIERS];
  bit active[NUM_CARRIERS];
  int lane[NUM_CARRIERS];
  model_burst_t bursts[NUM_CARRIERS][$];

  // results
  int plan_errors;
  int tickets;
  int openings;
  int drops[8];

  function new(int unsigned lead_clocks);
    lead = lead_clocks;
    reset();
  endfunction

  function void reset();
    run_prev = 0;
    pending = 0;
    cur_bank = 0;
    dec_bank = 0;
    cur_sf = 0;
    dec_sf = 24'hFFFFFF;
    lead_on = 0;
    gap_on = 0;
    announced = 0;
    wait_on = 0;
    switched = 0;
    table_sf.delete();
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      queue[c].delete();
      bursts[c].delete();
      seq[c] = 0;
      last_end[c] = 0;
      active[c] = 0;
      lane[c] = 0;
    end
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < NUM_CARRIERS; c++) begin
        seg[b][c] = '0;
        cfg[b][c] = '0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // TIME CONVERSION
  // ---------------------------------------------------------------------------
  static function longint floor16(longint value);
    return value >>> 16;
  endfunction

  static function longint clamp_need(longint value);
    if (value < 0) return 0;
    if (value > 64'hFFFFFF) return 64'hFFFFFF;
    return value;
  endfunction

  function automatic model_entry_t convert(int c, int unsigned sf, longint t_sf, bit bank, int e);
    model_entry_t m;
    logic [63:0] raw;
    longint p;
    longint rs;
    longint ra;
    longint rl;
    int start;
    int uwl;
    raw = plan[bank][e];
    m.sf = sf;
    m.entry = e;
    m.bank = bank;
    m.modulation = mod_t'(raw[37:36]);
    m.length = int'(raw[35:24]) + 1;
    m.uw_index = int'(raw[40:38]);
    m.uw_length = uw[m.uw_index].length;
    m.aperture = int'(raw[45:41]);
    m.cfg = cfg[bank][c];
    start = int'(raw[23:4]);
    m.error = raw[3:0] != 4'(c) || m.modulation == MOD_RSVD || m.uw_length == UW_LEN_RSVD ||
        m.aperture > 16;
    p = longint'(m.cfg.sym_period);
    rs = longint'(start) * p;
    ra = longint'(m.aperture + FILL_SYMBOLS) * p;
    rl = longint'(m.length) * p;
    uwl = (m.uw_length == UW_LEN_32) ? 32 : (m.uw_length == UW_LEN_48) ? 48 : 64;
    m.t_open = t_sf + floor16(rs - ra);
    m.t_start = t_sf + floor16(rs);
    m.t_end = t_sf + floor16(rs + rl);
    m.need = clamp_need(floor16(2 * ra + rl + 2 * p));
    m.lowered = clamp_need(floor16(rl + 4 * p - longint'(uwl) * p));
    m.payload_bad = m.length - uwl < 32;
    return m;
  endfunction

  static function bit chain_differs(carrier_cfg_t a, carrier_cfg_t b);
    return a.nco_freq != b.nco_freq || a.sym_period != b.sym_period || a.sym_inc != b.sym_inc ||
        a.rolloff != b.rolloff || a.tim_kp_shift != b.tim_kp_shift ||
        a.tim_ki_shift != b.tim_ki_shift;
  endfunction

  // ---------------------------------------------------------------------------
  // SUPERFRAMES
  // ---------------------------------------------------------------------------
  function void enter_superframe(int unsigned k, longint t_sf, bit bank);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      segment_t s;
      s = seg[bank][c];
      if (c == UNUSED_CARRIER) begin
        plan_errors += int'(s.count);
        continue;
      end
      if (!cfg[bank][c].enable || s.count == 0) continue;
      for (int i = 0; i < int'(s.count); i++) begin
        queue[c].push_back(convert(c, k, t_sf, bank, (int'(s.first) + i) % PLAN_DEPTH));
      end
    end
  endfunction

  // Frame registers for clock t, given the inputs of clock t.
  function void step_frame(longint t, bit run, bit ext, longint sf_len, longint sf_delay,
                           bit strobe, bit request);
    bit run_rise;
    bit start_pre;
    bit decide_int;
    bit decide_ext;
    bit strobe_ok;
    bit bank_k;
    bit pending_n;
    bit switch_clock;
    int unsigned k;
    longint len_c;
    longint delay_c;

    len_c = (sf_len < lead) ? lead : sf_len;
    delay_c = (sf_delay < lead) ? lead : sf_delay;
    run_rise = run && !run_prev;
    // a request while one is pending or in the clock of the switch has no effect
    switch_clock = switched;
    switched = 0;
    pending_n = pending || (request && !switch_clock);

    if (!run) begin
      lead_on = 0;
      gap_on = 0;
      announced = 0;
      wait_on = 0;
      foreach (table_sf[i]) table_sf[i].valid = 0;
      for (int c = 0; c < NUM_CARRIERS; c++) queue[c].delete();
      if (pending) begin
        cur_bank  = !cur_bank;
        dec_bank  = cur_bank;
        pending_n = 0;
        switched  = 1;
      end else begin
        dec_bank = cur_bank;
      end
    end else begin
      start_pre = lead_on && t == lead_start - 1;
      strobe_ok = ext && strobe && !announced;
      if (ext && strobe && announced) plan_errors++;
      decide_int = !ext && (run_rise || (gap_on && t == gap_next));
      decide_ext = ext && ((wait_on && t == wait_until) || (strobe_ok && delay_c == lead));
      k = run_rise ? 0 : (dec_sf + 1) & 24'hFFFFFF;
      bank_k = (pending && dec_bank == cur_bank) ? !dec_bank : dec_bank;

      if (run_rise) begin
        dec_sf = 24'hFFFFFF;
        cur_sf = 24'hFFFFFF;
        table_sf.delete();
      end
      if (start_pre) begin
        lead_on = 0;
        announced = 0;
        cur_sf = dec_sf;
        if (dec_bank != cur_bank) begin
          pending_n = 0;
          switched  = 1;
        end
        cur_bank = dec_bank;
      end
      if (strobe_ok) begin
        announced   = 1;
        table_sf[k] = '{valid: 1, start: t + delay_c, bank: 0};
        if (delay_c > lead) begin
          wait_on = 1;
          wait_until = t + delay_c - lead;
        end
      end
      if (decide_int || decide_ext) begin
        lead_on = 1;
        lead_start = t + lead;
        dec_sf = k;
        dec_bank = bank_k;
        wait_on = 0;
        table_sf[k] = '{valid: 1, start: t + lead, bank: bank_k};
        if (decide_int) begin
          gap_on = 1;
          gap_next = t + len_c;
          table_sf[(k+1)&24'hFFFFFF] = '{valid: 1, start: t + lead + len_c, bank: 0};
        end else if (table_sf.exists((k + 1) & 24'hFFFFFF)) begin
          table_sf[(k+1)&24'hFFFFFF].valid = 0;
        end
        enter_superframe(k, t + lead, bank_k);
      end
    end
    pending  = pending_n;
    run_prev = run;
  endfunction

  // ---------------------------------------------------------------------------
  // TICKETS
  // ---------------------------------------------------------------------------
  // Resolves errors and entries beyond their superframe at the head.
  function void settle_head(int c);
    while (queue[c].size() > 0) begin
      model_entry_t h;
      int unsigned  next_sf;
      h = queue[c][0];
      if (h.error) begin
        plan_errors++;
        void'(queue[c].pop_front());
        continue;
      end
      next_sf = (h.sf + 1) & 24'hFFFFFF;
      if (table_sf.exists(
              next_sf
          ) && table_sf[next_sf].valid && h.t_start >= table_sf[next_sf].start) begin
        while (queue[c].size() > 0 && queue[c][0].sf == h.sf) begin
          plan_errors++;
          void'(queue[c].pop_front());
        end
        continue;
      end
      break;
    end
  endfunction

  // Expected ticket and opening of clock t.
  function void expect_ticket(longint t, bit run, logic [NUM_CARRIERS-1:0] busy,
                              output ticket_t ticket, output open_req_t open_req[NUM_LANES],
                              output int issued);
    ticket = '0;
    issued = -1;
    for (int l = 0; l < NUM_LANES; l++) open_req[l] = '0;
    if (!run) return;
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      settle_head(c);
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (queue[c].size() > 0 && queue[c][0].t_open <= t) begin
        ticket_of(c, t, busy, ticket, open_req);
        issued = c;
        return;
      end
    end
  endfunction

  // Ticket and opening of carrier c's head entry presented in clock t. An
  // entry presented 63 clocks or more after its opening is a plan conflict.
  function void ticket_of(int c, longint t, logic [NUM_CARRIERS-1:0] busy, output ticket_t ticket,
                          output open_req_t open_req[NUM_LANES]);
    model_entry_t h;
    reason_t reason;
    ticket = '0;
    for (int l = 0; l < NUM_LANES; l++) open_req[l] = '0;
    h = queue[c][0];
    if (h.t_start < last_end[c] || (active[c] && chain_differs(h.cfg, chain[c])) ||
        t - h.t_open >= longint'(2 ** OPEN_LATE_W - 1)) begin
      reason = REASON_PLAN_CONFLICT;
    end else if (h.payload_bad) begin
      reason = REASON_PAYLOAD_RULE;
    end else if (busy[c]) begin
      reason = REASON_QUEUE_FULL;
    end else begin
      reason = REASON_NONE;
    end
    ticket.valid = 1;
    ticket.carrier = carrier_t'(c);
    ticket.seq = seq_t'(seq[c]);
    ticket.superframe = SF_W'(h.sf);
    ticket.entry = ENTRY_W'(h.entry);
    ticket.bank = h.bank;
    ticket.dropped = reason != REASON_NONE;
    ticket.reason = reason;
    if (reason == REASON_NONE) begin
      open_req_t o;
      o.valid = 1;
      o.cold = !active[c];
      o.late = OPEN_LATE_W'(t - h.t_open);
      o.desc.seq = seq_t'(seq[c]);
      o.desc.carrier = carrier_t'(c);
      o.desc.superframe = SF_W'(h.sf);
      o.desc.entry = ENTRY_W'(h.entry);
      o.desc.bank = h.bank;
      o.desc.modulation = h.modulation;
      o.desc.length_m1 = LEN_M1_W'(h.length - 1);
      o.desc.uw_index = UW_IDX_W'(h.uw_index);
      o.desc.uw_length = h.uw_length;
      o.desc.aperture = APERTURE_W'(h.aperture);
      o.desc.cfg = h.cfg;
      open_req[c/8] = o;
    end
  endfunction

  // Applies the ticket of clock t and the notes and ends of clock t.
  function void step_carriers(longint t, int issued, bit opened, bit [NUM_CARRIERS-1:0] note_valid,
                              bit [NUM_CARRIERS-1:0] note_detected,
                              bit [NUM_CARRIERS-1:0] end_valid);
    if (issued >= 0) begin
      model_entry_t h;
      h = queue[issued].pop_front();
      seq[issued] = (seq[issued] + 1) & 16'hFFFF;
      tickets++;
      if (opened) begin
        model_burst_t b;
        last_end[issued] = h.t_end;
        chain[issued] = h.cfg;
        lane[issued]++;
        b.need = t + h.need;
        b.detected = 0;
        b.seq = (seq[issued] - 1) & 16'hFFFF;
        bursts[issued].push_back(b);
        lowered_need[issued][b.seq] = h.lowered;
        openings++;
      end
    end
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      bit open_c;
      open_c = opened && issued == c;
      if (note_valid[c]) begin
        int head;
        head = -1;
        foreach (bursts[c][i]) begin
          if (!bursts[c][i].detected && head < 0) head = i;
        end
        if (head >= 0) begin
          if (note_detected[c]) begin
            bursts[c][head].need = t + lowered_of(c, head);
            bursts[c][head].detected = 1;
          end else begin
            bursts[c].delete(head);
            lane[c]--;
          end
        end
      end
      if (end_valid[c] && lane[c] > 0) lane[c]--;
      active[c] = open_c || (active[c] && (feed_at(c, t + 1) || lane[c] > 0));
    end
  endfunction

  // lowered need of an open burst, kept beside its need
  longint lowered_need[NUM_CARRIERS][int unsigned];

  function longint lowered_of(int c, int head);
    return lowered_need[c][bursts[c][head].seq];
  endfunction

  function bit feed_at(int c, longint t);
    foreach (bursts[c][i]) begin
      if (bursts[c][i].need > t) return 1;
    end
    return 0;
  endfunction

  // Bursts whose need has passed no longer matter.
  function void prune(longint t);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      for (int i = bursts[c].size() - 1; i >= 0; i--) begin
        if (bursts[c][i].detected && bursts[c][i].need <= t) bursts[c].delete(i);
      end
    end
  endfunction

endclass
