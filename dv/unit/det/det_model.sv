// Reference model of the detector, written from the specification: window,
// metric, threshold, search and outcomes per carrier, in exact integers.
class det_model;
  typedef struct {
    burst_desc_t desc;
    int s0;
  } burst_t;

  typedef struct {
    longint c;
    longint p;
    longint s_re[MAX_SEGS];
    longint s_im[MAX_SEGS];
  } metric_t;

  uw_entry_t uw_table[UW_ENTRIES];
  int bits;  // detector word per rail, 0 for the full 16-bit samples
  int item_count[LANE_CHANNELS];  // items since the cold opening, up to the ready count
  longint level[LANE_CHANNELS];
  int scale[LANE_CHANNELS];
  int hist_re[LANE_CHANNELS][2][UW_MAX_LEN];
  int hist_im[LANE_CHANNELS][2][UW_MAX_LEN];
  burst_t bursts[LANE_CHANNELS][$];
  bit searching[LANE_CHANNELS];
  int pass_offset[LANE_CHANNELS];
  metric_t metrics[LANE_CHANNELS][int];
  det_event_t expected[$];
  bit verbose;

  function new(int bits = DET_SAMPLE_W);
    this.bits = bits;
  endfunction

  function void reset();
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      item_count[c] = 0;
      level[c] = 0;
      scale[c] = 0;
      bursts[c].delete();
      metrics[c].delete();
      searching[c] = 0;
    end
    expected.delete();
  endfunction

  // Window of the head burst in half symbols from 2*s0
  static function int window_first(int length);
    return 2 * (F_SYM + length - 1 - M_SYM);
  endfunction

  static function int window_last(int length, int aperture);
    return 2 * (F_SYM + 2 * aperture + length - 1 + M_SYM) + 1;
  endfunction

  function metric_t correlate(int c, int phase, burst_desc_t desc);
    metric_t m;
    int length = uw_len(desc.uw_length);
    logic [2*UW_MAX_LEN-1:0] symbols = uw_table[desc.uw_index].symbols;
    m.c = 0;
    m.p = 0;
    for (int j = 0; j < MAX_SEGS; j++) begin
      m.s_re[j] = 0;
      m.s_im[j] = 0;
    end
    // r_k is the sample of age L-1-k, u_k the UW point
    for (int k = 0; k < length; k++) begin
      longint x = hist_re[c][phase][length-1-k];
      longint y = hist_im[c][phase][length-1-k];
      longint a = symbols[2*k] ? -1 : 1;
      longint b = symbols[2*k+1] ? -1 : 1;
      m.s_re[k/SEG_LEN] += x * a + y * b;
      m.s_im[k/SEG_LEN] += y * a - x * b;
      m.p += x * x + y * y;
    end
    for (int j = 0; j < MAX_SEGS; j++) begin
      m.c += m.s_re[j] * m.s_re[j] + m.s_im[j] * m.s_im[j];
    end
    return m;
  endfunction

  // Rounded to nearest (halves up) after the carrier's shift, saturated symmetrically
  function int reduce(int x, int shift);
    int limit = (1 << (bits - 1)) - 1;
    int y = ((2 * x) >>> shift) + 1;
    y = y >>> 1;
    if (y > limit) return limit;
    if (y < -limit) return -limit;
    return y;
  endfunction

  // Shift that puts the leading one of the level SCALE_OFFSET bits above the LSB
  static function int scale_of(longint value);
    int msb = 0;
    for (int b = 0; b < 40; b++) if (value[b]) msb = b;
    return (msb > SCALE_OFFSET) ? msb - SCALE_OFFSET : 0;
  endfunction

  // The detector word of one item, from the carrier's items since its cold opening
  function void scaled(int c, mf_item_t item, output int re, output int im);
    int index = (item.open && item.cold) ? 0 : item_count[c];
    int x = int'(item.data.re);
    int y = int'(item.data.im);
    item_count[c] = (index == SCALE_READY) ? index : index + 1;
    if (index >= SCALE_FIRST && index < SCALE_FIRST + SCALE_ITEMS) begin
      if (index == SCALE_FIRST) level[c] = 0;
      level[c] += longint'(x < 0 ? -x : x) + longint'(y < 0 ? -y : y);
    end
    if (index == SCALE_FIRST + SCALE_ITEMS) scale[c] = scale_of(level[c]);
    if (bits == 0) begin
      re = x;
      im = y;
    end else if (index == SCALE_READY) begin
      re = reduce(x, scale[c]);
      im = reduce(y, scale[c]);
    end else begin
      re = 0;
      im = 0;
    end
  endfunction

  // C/P of a above C/P of b, by cross-multiplication
  static function bit greater(metric_t a, metric_t b);
    logic [127:0] left = 128'(a.c) * 128'(b.p);
    logic [127:0] right = 128'(b.c) * 128'(a.p);
    return left > right;
  endfunction

  // Descriptor fields that the detection carries (det.rst, Ports), the others zero
  static function burst_desc_t detection_desc(burst_desc_t d);
    burst_desc_t kept = '0;
    kept.seq = d.seq;
    kept.carrier = d.carrier;
    kept.modulation = d.modulation;
    kept.length_m1 = d.length_m1;
    kept.uw_index = d.uw_index;
    kept.uw_length = d.uw_length;
    kept.aperture = d.aperture;
    kept.cfg.sym_inc = d.cfg.sym_inc;
    kept.cfg.car_kp_shift = d.cfg.car_kp_shift;
    kept.cfg.car_ki_shift = d.cfg.car_ki_shift;
    kept.cfg.win_tan = d.cfg.win_tan;
    kept.cfg.win_track = d.cfg.win_track;
    kept.cfg.llr6 = d.cfg.llr6;
    return kept;
  endfunction

  function void finish(int c, bit detected, int peak, longint cycle);
    det_event_t ev;
    burst_t head = bursts[c][0];
    ev.cycle = cycle;
    ev.detected = detected;
    ev.carrier = head.desc.carrier;
    ev.seq = head.desc.seq;
    ev.det = '0;
    if (detected) begin
      metric_t m = metrics[c][peak];
      int position = 2 * head.s0 + peak;
      ev.det.valid = 1'b1;
      ev.det.open_sym = sym_num_t'(head.s0);
      ev.det.peak_sym = sym_num_t'(position >> 1);
      ev.det.peak_mid = position[0];
      for (int j = 0; j < MAX_SEGS; j++) begin
        ev.det.seg_re[j] = SEG_W'(m.s_re[j]);
        ev.det.seg_im[j] = SEG_W'(m.s_im[j]);
      end
      ev.det.metric_early = METRIC_W'(metrics[c][peak-1].c);
      ev.det.metric_peak = METRIC_W'(m.c);
      ev.det.metric_late = METRIC_W'(metrics[c][peak+1].c);
      ev.det.power = POWER_W'(m.p);
      ev.metric_early = real'(metrics[c][peak-1].c);
      ev.metric_peak = real'(m.c);
      ev.metric_late = real'(metrics[c][peak+1].c);
      ev.power = real'(m.p);
      ev.det.desc = detection_desc(head.desc);
    end
    expected.push_back(ev);
    void'(bursts[c].pop_front());
    metrics[c].delete();
    searching[c] = 0;
  endfunction

  // One accepted item of the lane stream
  function void push(mf_item_t item, burst_desc_t desc, longint cycle);
    int c = int'(item.carrier[LANE_CH_W-1:0]);
    int phase = int'(item.mid);
    burst_t head;
    int length;
    int offset;
    int first;
    int last;
    int re;
    int im;

    scaled(c, item, re, im);
    if (item.open && item.cold) begin
      for (int p = 0; p < 2; p++) begin
        for (int k = 0; k < UW_MAX_LEN; k++) begin
          hist_re[c][p][k] = 0;
          hist_im[c][p][k] = 0;
        end
      end
    end
    if (item.open) begin
      burst_t b;
      b.desc = desc;
      b.s0   = int'(item.sym);
      bursts[c].push_back(b);
    end
    for (int k = UW_MAX_LEN - 1; k > 0; k--) begin
      hist_re[c][phase][k] = hist_re[c][phase][k-1];
      hist_im[c][phase][k] = hist_im[c][phase][k-1];
    end
    hist_re[c][phase][0] = re;
    hist_im[c][phase][0] = im;

    if (bursts[c].size() == 0) return;
    head   = bursts[c][0];
    length = uw_len(head.desc.uw_length);
    first  = window_first(length);
    last   = window_last(length, int'(head.desc.aperture));
    offset = (2 * int'(item.sym) + phase - 2 * head.s0) & (POS_MOD - 1);
    if (offset >= POS_MOD / 2) return;  // before the opening of the head burst

    if (offset >= first - 1 && offset <= last + SEARCH_SAMPLES + 1) begin
      metrics[c][offset] = correlate(c, phase, head.desc);
    end

    if (!searching[c]) begin
      if (offset >= first && offset <= last &&
          4096 * metrics[c][offset].c >=
          longint'(uw_table[head.desc.uw_index].threshold) * length * metrics[c][offset].p) begin
        searching[c]   = 1;
        pass_offset[c] = offset;
      end else if (offset >= last) begin
        finish(c, 0, 0, cycle);
      end
    end else begin
      int p = pass_offset[c];
      if (offset == p + SEARCH_SAMPLES || offset == p + SEARCH_SAMPLES + 1) begin
        int peak = p;
        for (int k = p + 1; k <= p + SEARCH_SAMPLES; k++) begin
          if (greater(metrics[c][k], metrics[c][peak])) peak = k;
        end
        if (verbose) begin
          for (int k = p - 1; k <= offset; k++)
          $display(
              "  model carrier %0d offset %0d C %0d P %0d ratio %f",
              c,
              k,
              metrics[c][k].c,
              metrics[c][k].p,
              real'(metrics[c][k].c) / real'(metrics[c][k].p)
          );
        end
        if (offset == p + SEARCH_SAMPLES + 1 || peak != p + SEARCH_SAMPLES) begin
          finish(c, 1, peak, cycle);
        end
      end
    end
  endfunction
endclass
