package sd_model_pkg;
  import sd_pkg::*;
  import sd_tb_math_pkg::uniform;
  import sd_tb_math_pkg::gauss;

  // ---------------------------------------------------------------------------
  // CONSTANTS
  // ---------------------------------------------------------------------------
  localparam real PI = 3.14159265358979323846;
  localparam real TWO_PI = 2.0 * PI;
  localparam real SQRT_HALF = 0.70710678118654752440;
  localparam real CLOCK_HZ = 64.0e6;
  localparam real CHANNEL_HZ = 8.0e6;
  localparam real CHANNEL_SPACING_HZ = 4.0e6;
  localparam real BAND_EDGE_HZ = 2.4e6;  // occupied band limit around a channel centre
  localparam real NEIGHBOUR_GAP_HZ = 0.3e6;  // free gap kept between adjacent carriers
  localparam int PULSE_SPAN = 8;  // RRC half length, symbols
  localparam int PULSE_OVS = 256;  // table points per symbol
  localparam int ADC_MAX = 2047;
  localparam int OPEN_QUIET = 1024;  // clocks after a superframe start without openings
  // Clocks after a burst's last feed need by which its lane has surely
  // drained: 256 ring symbols read 14 clocks apart, filters and sd_map
  localparam real LANE_DRAIN = 8192.0;

  typedef enum int {
    ST_DETECTED = 0,
    ST_MISSED   = 1,
    ST_DROPPED  = 2
  } model_status_e;

  // Allowed outcomes of one expected record, one bit per (status, reason)
  localparam int OK_DETECTED = 1 << 0;
  localparam int OK_MISSED = 1 << 1;
  localparam int OK_PLAN_CONFLICT = 1 << 2;
  localparam int OK_PAYLOAD_RULE = 1 << 3;
  localparam int OK_QUEUE_FULL = 1 << 4;
  localparam int OK_LLR_SPACE = 1 << 5;
  localparam int OK_LLR_OVERFLOW = 1 << 6;
  localparam int OK_RING_OVERFLOW = 1 << 7;
  localparam int OK_BUS_ERROR = 1 << 8;

  function automatic int outcome_bit(int status, int reason);
    if (status == ST_DETECTED) return OK_DETECTED;
    if (status == ST_MISSED) return OK_MISSED;
    case (reason)
      1: return OK_PLAN_CONFLICT;
      2: return OK_PAYLOAD_RULE;
      3: return OK_QUEUE_FULL;
      4: return OK_LLR_SPACE;
      5: return OK_LLR_OVERFLOW;
      6: return OK_RING_OVERFLOW;
      7: return OK_BUS_ERROR;
      default: return 0;
    endcase
  endfunction

  function automatic string outcome_names(int mask);
    string s = "";
    string names[9] = '{
        "detected",
        "missed",
        "plan conflict",
        "payload rule",
        "queue full",
        "LLR space",
        "LLR overflow",
        "ring overflow",
        "bus error"
    };
    for (int i = 0; i < 9; i++) begin
      if (mask[i]) s = (s == "") ? names[i] : {s, "|", names[i]};
    end
    return s;
  endfunction

  // ---------------------------------------------------------------------------
  // NUMBERS
  // ---------------------------------------------------------------------------
  function automatic real urange(real lo, real hi);
    return lo + (hi - lo) * uniform();
  endfunction

  function automatic int irange(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo, 0));
  endfunction

  function automatic real fabs(real x);
    return (x < 0.0) ? -x : x;
  endfunction

  function automatic real frac(real x);
    return x - $floor(x);
  endfunction

  // Signed fraction in [-0.5, 0.5)
  function automatic real wrap_half(real x);
    return x - $floor(x + 0.5);
  endfunction

  function automatic real db(real x);
    return 10.0 * $log10(x);
  endfunction

  function automatic real undb(real x);
    return 10.0 ** (x / 10.0);
  endfunction

  function automatic real erfc(real x);
    real z = (x < 0.0) ? -x : x;
    real t = 1.0 / (1.0 + 0.5 * z);
    real r;
    r = t * $exp(-z * z - 1.26551223 + t * (1.00002368 + t * (0.37409196 + t * (0.09678418 +
        t * (-0.18628806 + t * (0.27886807 + t * (-1.13520398 + t * (1.48851587 +
        t * (-0.82215223 + t * 0.17087277)))))))));
    return (x >= 0.0) ? r : 2.0 - r;
  endfunction

  function automatic real qfunc(real x);
    return 0.5 * erfc(x * SQRT_HALF);
  endfunction

  // Uncoded Gray QPSK bit error rate at Eb/N0 in dB
  function automatic real qpsk_ber(real ebn0_db);
    return qfunc($sqrt(2.0 * undb(ebn0_db)));
  endfunction

  // Bit error rate of every modulation at Es/N0 in dB (Gray, nearest-neighbour bound for 8PSK)
  function automatic real theory_ber(int modulation, real esn0_db);
    real es = undb(esn0_db);
    case (modulation)
      0: return qfunc($sqrt(2.0 * es));
      1: return qfunc($sqrt(es));
      default: return 2.0 / 3.0 * qfunc($sqrt(2.0 * es) * $sin(PI / 8.0));
    endcase
  endfunction

  function automatic int bits_per_symbol(int modulation);
    return (modulation == 0) ? 1 : (modulation == 1) ? 2 : 3;
  endfunction

  function automatic int uw_length_of(int code);
    return (code == 0) ? 32 : (code == 1) ? 48 : 64;
  endfunction

  function automatic int decim_of_period(int unsigned sym_period);
    if (sym_period < (40 << 16)) return 0;
    if (sym_period < (80 << 16)) return 1;
    if (sym_period < (160 << 16)) return 2;
    if (sym_period < (320 << 16)) return 3;
    return 4;
  endfunction

  function automatic real channel_centre_hz(int carrier);
    return (carrier < 9) ? carrier * CHANNEL_SPACING_HZ : (carrier - 16) * CHANNEL_SPACING_HZ;
  endfunction

  function automatic bit carrier_valid(int carrier);
    return carrier >= 0 && carrier < 16 && carrier != 8;
  endfunction

  // Detection threshold T (unsigned 4.12) for a UW length. For noise alone
  // C/(2P) is Gamma(n)/n over n segments, and x = 5.17, 6.16, 8.03 for 4, 3, 2
  // segments gives one false pass in about 5.6e5 positions. An A = 16 window
  // has 70 positions, so 2,000 noise-only apertures expect about 0.25 false
  // detections, well inside the limit of 2 that a run of that size must meet.
  function automatic int default_threshold(int uw_len);
    real x = (uw_len == 64) ? 5.17 : (uw_len == 48) ? 6.16 : 8.03;
    return int'($floor(2.0 * x / uw_len * 4096.0 + 0.5));
  endfunction

  // ---------------------------------------------------------------------------
  // CONSTELLATIONS
  // ---------------------------------------------------------------------------
  // Payload bits b0 b1 b2 of one symbol, symbol index n counted from the UW start
  function automatic void map_symbol(input int modulation, input int b0, input int b1, input int b2,
                                     input int n, output real re, output real im);
    real angle;
    int  label;
    int  k;
    int  psk8  [8] = '{0, 1, 3, 2, 7, 6, 4, 5};  // label b0b1b2 to k
    case (modulation)
      0: begin
        angle = PI / 4.0 + (n % 4) * PI / 2.0;
        re = (1 - 2 * b0) * $cos(angle);
        im = (1 - 2 * b0) * $sin(angle);
      end
      1: begin
        re = (1 - 2 * b0) * SQRT_HALF;
        im = (1 - 2 * b1) * SQRT_HALF;
      end
      default: begin
        label = b0 * 4 + b1 * 2 + b2;
        k = psk8[label];
        re = $cos(k * PI / 4.0);
        im = $sin(k * PI / 4.0);
      end
    endcase
  endfunction

  // Max-log LLR of bit j of symbol n at z, over unit-magnitude points;
  // positive favours 0
  function automatic real maxlog_llr(input int modulation, input int n, input real re,
                                     input real im, input int j);
    real best[2] = '{-1.0e30, -1.0e30};
    int  nbits = bits_per_symbol(modulation);
    for (int label = 0; label < (1 << nbits); label++) begin
      int  b[3] = '{0, 0, 0};
      real pr;
      real pi_;
      real m;
      for (int i = 0; i < nbits; i++) b[i] = (label >> i) & 1;
      map_symbol(modulation, b[0], b[1], b[2], n, pr, pi_);
      m = re * pr + im * pi_;
      if (m > best[b[j]]) best[b[j]] = m;
    end
    return best[0] - best[1];
  endfunction

  function automatic void uw_point(input int value, output real re, output real im);
    re = (1 - 2 * (value & 1)) * SQRT_HALF;
    im = (1 - 2 * ((value >> 1) & 1)) * SQRT_HALF;
  endfunction

  // Nearest point by exhaustive search, returns the bits
  function automatic void decide(input int modulation, input int n, input real re, input real im,
                                 output int b0, output int b1, output int b2);
    real best = -1.0e30;
    real pr;
    real pi_;
    real m;
    int  nbits = bits_per_symbol(modulation);
    b0 = 0;
    b1 = 0;
    b2 = 0;
    for (int label = 0; label < (1 << nbits); label++) begin
      int x0 = (nbits == 1) ? label : (nbits == 2) ? (label >> 1) & 1 : (label >> 2) & 1;
      int x1 = (nbits == 2) ? label & 1 : (label >> 1) & 1;
      int x2 = label & 1;
      map_symbol(modulation, x0, x1, x2, n, pr, pi_);
      m = re * pr + im * pi_;
      if (m > best) begin
        best = m;
        b0   = x0;
        b1   = (nbits >= 2) ? x1 : 0;
        b2   = (nbits == 3) ? x2 : 0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // PULSE
  // ---------------------------------------------------------------------------
  class rrc_pulse;
    real alpha;
    real tab[];

    static function real rrc(real alpha, real t);
      real num;
      real den;
      if (t < 1.0e-9 && t > -1.0e-9) return 1.0 - alpha + 4.0 * alpha / PI;
      if (fabs(fabs(4.0 * alpha * t) - 1.0) < 1.0e-9)
        return alpha * SQRT_HALF * ((1.0 + 2.0 / PI) * $sin(
            PI / (4.0 * alpha)
        ) + (1.0 - 2.0 / PI) * $cos(
            PI / (4.0 * alpha)
        ));
      num = $sin(PI * t * (1.0 - alpha)) + 4.0 * alpha * t * $cos(PI * t * (1.0 + alpha));
      den = PI * t * (1.0 - (4.0 * alpha * t) ** 2);
      return num / den;
    endfunction

    function new(real alpha);
      int  n = 2 * PULSE_SPAN * PULSE_OVS + 2;
      real energy = 0.0;
      real scale;
      this.alpha = alpha;
      tab = new[n];
      for (int i = 0; i < n; i++) tab[i] = rrc(alpha, real'(i) / PULSE_OVS - PULSE_SPAN);
      tab[n-1] = 0.0;
      tab[0]   = 0.0;
      // Unit energy per symbol after truncation
      for (int i = 0; i < n - 1; i++) energy += tab[i] * tab[i];
      scale = 1.0 / $sqrt(energy / PULSE_OVS);
      for (int i = 0; i < n; i++) tab[i] *= scale;
    endfunction

    function real at(real tau);
      real x;
      int  i;
      if (tau <= -PULSE_SPAN || tau >= PULSE_SPAN) return 0.0;
      x = (tau + PULSE_SPAN) * PULSE_OVS;
      i = int'($floor(x));
      x -= i;
      return tab[i] * (1.0 - x) + tab[i+1] * x;
    endfunction
  endclass

  class pulse_bank;
    static rrc_pulse pulses[3];

    static function rrc_pulse get(int rolloff);
      if (pulses[rolloff] == null) pulses[rolloff] = new(alpha_of(rolloff));
      return pulses[rolloff];
    endfunction

    static function real alpha_of(int rolloff);
      return (rolloff == 0) ? 0.2 : (rolloff == 1) ? 0.25 : 0.35;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  class carrier_setting;
    bit enable;
    int rolloff;
    int nco_freq;  // signed 0.32 of 8 MHz
    int unsigned sym_period;  // 16.16 clocks
    int unsigned sym_inc;  // 0.24 half symbols per sd_mf input sample
    int tim_kp = 4;
    int tim_ki = 13;
    int car_kp = 5;
    int car_ki = 10;
    int win_tan = 9459;  // tan(30 degrees), 2.14
    bit win_track = 1'b1;
    bit llr6 = 1'b1;

    function new();
      enable   = 1'b0;
      rolloff  = 1;
      nco_freq = 0;
      set_period(64.0);
    endfunction

    function carrier_setting copy();
      carrier_setting c = new();
      c.enable = enable;
      c.rolloff = rolloff;
      c.nco_freq = nco_freq;
      c.sym_period = sym_period;
      c.sym_inc = sym_inc;
      c.tim_kp = tim_kp;
      c.tim_ki = tim_ki;
      c.car_kp = car_kp;
      c.car_ki = car_ki;
      c.win_tan = win_tan;
      c.win_track = win_track;
      c.llr6 = llr6;
      return c;
    endfunction

    function void set_period(real clocks);
      int d;
      sym_period = int'($floor(clocks * 65536.0 + 0.5));
      d = decim_of_period(sym_period);
      sym_inc = int'($floor(16.0 * (2.0 ** d) / period() * 16777216.0 + 0.5));
    endfunction

    function void set_nco_hz(real hz);
      nco_freq = int'($floor(hz / CHANNEL_HZ * 4294967296.0 + 0.5));
    endfunction

    function real period();
      return real'(sym_period) / 65536.0;
    endfunction

    function real rs_hz();
      return CLOCK_HZ / period();
    endfunction

    function real alpha();
      return pulse_bank::alpha_of(rolloff);
    endfunction

    function real nco_hz();
      return real'(nco_freq) * CHANNEL_HZ / 4294967296.0;
    endfunction

    function real half_band_hz();
      return rs_hz() * (1.0 + alpha()) / 2.0;
    endfunction

    // Settings that the chain of an open burst depends on
    function bit same_chain(carrier_setting o);
      return nco_freq == o.nco_freq && sym_period == o.sym_period && sym_inc == o.sym_inc &&
          rolloff == o.rolloff && tim_kp == o.tim_kp && tim_ki == o.tim_ki;
    endfunction

    function void words(output int unsigned w[6]);
      w[0] = enable | (rolloff << 1) | (win_track << 3) | (llr6 << 4);
      w[1] = nco_freq;
      w[2] = sym_period;
      w[3] = sym_inc;
      w[4] = tim_kp | (tim_ki << 4) | (car_kp << 8) | (car_ki << 12);
      w[5] = win_tan;
    endfunction
  endclass

  class uw_entry;
    int len_code;
    int threshold;
    int sym[64];

    function new(int len_code = 2);
      this.len_code = len_code;
      threshold = default_threshold(uw_length_of(len_code));
      for (int i = 0; i < 64; i++) sym[i] = $urandom_range(3, 0);
    endfunction

    function int length();
      return uw_length_of(len_code);
    endfunction

    function void words(output int unsigned w[5]);
      for (int k = 0; k < 4; k++) begin
        w[k] = 0;
        for (int n = 0; n < 16; n++) w[k] |= (sym[16*k+n] & 3) << (2 * n);
      end
      w[4] = (len_code & 3) | (threshold << 16);
    endfunction
  endclass

  class plan_entry;
    int carrier;
    int start;
    int length;
    int modulation;
    int uw;
    int aperture;
    int index;  // position in its bank
    // Test intent, not programmed
    bit no_signal;  // nothing is sent in this entry's aperture
    bit walk;  // phase walk in the payload

    function new(int carrier = 0, int start = 0, int length = 64, int modulation = 1, int uw = 0,
                 int aperture = 0);
      this.carrier = carrier;
      this.start = start;
      this.length = length;
      this.modulation = modulation;
      this.uw = uw;
      this.aperture = aperture;
      index = -1;
    endfunction

    function bit [63:0] word();
      bit [63:0] w = '0;
      w[3:0]   = carrier[3:0];
      w[23:4]  = start[19:0];
      w[35:24] = 12'(length - 1);
      w[37:36] = modulation[1:0];
      w[40:38] = uw[2:0];
      w[45:41] = aperture[4:0];
      return w;
    endfunction
  endclass

  // One plan bank: carrier settings, segment table and entries
  class plan_bank;
    carrier_setting cfg[16];
    plan_entry per_carrier[16][$];
    plan_entry entries[$];
    int seg_first[16];
    int seg_count[16];

    function new();
      for (int c = 0; c < 16; c++) cfg[c] = new();
    endfunction

    function void add(plan_entry e);
      per_carrier[e.carrier].push_back(e);
    endfunction

    // Entries of a carrier are stored contiguously and in time order
    function void build();
      entries.delete();
      for (int c = 0; c < 16; c++) begin
        seg_first[c] = entries.size();
        seg_count[c] = per_carrier[c].size();
        foreach (per_carrier[c][i]) begin
          per_carrier[c][i].index = entries.size();
          entries.push_back(per_carrier[c][i]);
        end
        if (seg_count[c] == 0) seg_first[c] = 0;
      end
      if (entries.size() > PLAN_DEPTH) $fatal(1, "plan has %0d entries", entries.size());
    endfunction

    function int unsigned segment_word(int c);
      return (seg_first[c] & 32'h3ff) | ((seg_count[c] & 32'h7ff) << 10);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // BURSTS
  // ---------------------------------------------------------------------------
  // One scheduled occurrence of a plan entry and what was sent in it
  class tx_burst;
    int carrier;
    int superframe;
    int bank_id;
    plan_entry entry;
    carrier_setting cfg;
    int uw_len;
    int seq;
    real period;
    real t_sf;  // superframe start, clocks
    real t_s;  // nominal UW start
    real t_open;
    real t_end;  // nominal end, t_s + length * period
    real need_end;  // latest feed need set at the opening
    bit cold;  // the carrier is surely inactive at the opening
    bit collides;  // overlaps another sent burst of its carrier in true time
    bit present;  // signal sent
    bit outside;  // UW sent beyond the detector window
    int delta;  // whole-symbol start offset, -A..A
    real tau;  // fractional timing, symbols
    real f_off;  // cycles per symbol
    real phase0;  // cycles at the first UW symbol
    real walk_rate;  // extra cycles per symbol during the payload
    real clock_ppm;  // symbol clock offset against the plan's period
    real esn0_db;
    real amp;  // ADC LSB, per complex sample
    real fc_norm;  // carrier frequency in cycles per clock
    real t0;  // true time of the first UW symbol
    real t_first;
    real t_last;
    int nsym;
    real sym_re[];
    real sym_im[];
    byte bits[];  // payload bits in transmit order
    rrc_pulse pulse;

    function int payload_symbols();
      return entry.length - uw_len;
    endfunction

    // Period of the sent symbol clock, clocks
    function real sym_period();
      return period * (1.0 + clock_ppm * 1.0e-6);
    endfunction

    function int llr_count();
      return bits_per_symbol(entry.modulation) * payload_symbols();
    endfunction

    function int llr_bytes();
      return cfg.llr6 ? llr_count() : (llr_count() + 1) / 2;
    endfunction

    // Symbols, bits and timing from the random draws already set
    function void build(uw_entry uw);
      int nb = bits_per_symbol(entry.modulation);
      nsym   = entry.length;
      sym_re = new[nsym];
      sym_im = new[nsym];
      bits   = new[llr_count()];
      foreach (bits[i]) bits[i] = byte'($urandom_range(1, 0));
      for (int n = 0; n < nsym; n++) begin
        if (n < uw_len) uw_point(uw.sym[n], sym_re[n], sym_im[n]);
        else begin
          int k = (n - uw_len) * nb;
          map_symbol(entry.modulation, bits[k], (nb > 1) ? bits[k+1] : 0, (nb > 2) ? bits[k+2] : 0,
                     n, sym_re[n], sym_im[n]);
        end
      end
      t0 = t_s + (delta + tau) * period;
      t_first = t0 - PULSE_SPAN * sym_period();
      t_last = t0 + (nsym - 1 + PULSE_SPAN) * sym_period();
      fc_norm = (channel_centre_hz(carrier) + cfg.nco_hz()) / CLOCK_HZ;
      pulse = pulse_bank::get(cfg.rolloff);
    endfunction

    function real phase_at(real u);
      real ph = phase0 + f_off * u;
      if (u > uw_len) ph += walk_rate * (u - uw_len);
      return ph;
    endfunction

    // Complex envelope at time t, before the carrier
    function void envelope(input real t, output real re, output real im);
      real u = (t - t0) / sym_period();
      int  kmin = int'($ceil(u - PULSE_SPAN));
      int  kmax = int'($floor(u + PULSE_SPAN));
      real h;
      real ph;
      real sr = 0.0;
      real si = 0.0;
      if (kmin < 0) kmin = 0;
      if (kmax > nsym - 1) kmax = nsym - 1;
      for (int k = kmin; k <= kmax; k++) begin
        h = pulse.at(u - k);
        sr += h * sym_re[k];
        si += h * sym_im[k];
      end
      ph = TWO_PI * frac(phase_at(u));
      re = amp * (sr * $cos(ph) - si * $sin(ph));
      im = amp * (sr * $sin(ph) + si * $cos(ph));
    endfunction

    function void add_to(input longint t, inout real re, inout real im);
      real er;
      real ei;
      real ph;
      if (real'(t) < t_first || real'(t) > t_last) return;
      envelope(real'(t), er, ei);
      ph = TWO_PI * frac(fc_norm * real'(t));
      re += er * $cos(ph) - ei * $sin(ph);
      im += er * $sin(ph) + ei * $cos(ph);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // SIGNAL
  // ---------------------------------------------------------------------------
  // Composite ADC input: every present burst on its carrier, AWGN, DC, 12-bit quantizer
  class signal_gen;
    tx_burst pending[$];  // sorted by t_first
    tx_burst live[$];
    real noise_sigma;  // rms of the complex noise, LSB
    real dc_re;
    real dc_im;
    longint last_t;
    int clipped;
    longint produced;
    // Noise level steps, scale noise_step_scale[i] from noise_step_t[i] on
    real noise_step_t[$];
    real noise_step_scale[$];
    real noise_scale = 1.0;
    // Quantized samples kept for the model's matched filter
    bit keep;
    longint kept_t0 = -1;
    shortint kept_i[$];
    shortint kept_q[$];

    function new(real noise_sigma = 24.0);
      this.noise_sigma = noise_sigma;
      dc_re = 0.0;
      dc_im = 0.0;
      last_t = -1;
    endfunction

    function void clear();
      pending.delete();
      live.delete();
      last_t = -1;
    endfunction

    function void add(tx_burst b);
      int i = pending.size();
      if (!b.present) return;
      while (i > 0 && pending[i-1].t_first > b.t_first) i--;
      pending.insert(i, b);
    endfunction

    function void sample_real(input longint t, output real re, output real im);
      real sigma;
      while (noise_step_t.size() > 0 && noise_step_t[0] <= real'(t)) begin
        noise_scale = noise_step_scale.pop_front();
        void'(noise_step_t.pop_front());
      end
      sigma = noise_sigma * noise_scale * SQRT_HALF;
      re = dc_re + sigma * gauss();
      im = dc_im + sigma * gauss();
      while (pending.size() > 0 && pending[0].t_first <= real'(t))
      live.push_back(pending.pop_front());
      for (int i = live.size() - 1; i >= 0; i--) begin
        if (live[i].t_last < real'(t)) live.delete(i);
        else live[i].add_to(t, re, im);
      end
    endfunction

    function int quant(real x);
      int v = int'($floor(x + 0.5));
      if (v > ADC_MAX) begin
        clipped++;
        return ADC_MAX;
      end
      if (v < -ADC_MAX - 1) begin
        clipped++;
        return -ADC_MAX - 1;
      end
      return v;
    endfunction

    // Samples are asked for in time order
    function void sample (input longint t, output int i_adc, output int q_adc);
      real re;
      real im;
      sample_real(t, re, im);
      i_adc  = quant(re);
      q_adc  = quant(im);
      last_t = t;
      produced++;
      if (keep) begin
        if (kept_t0 < 0 || t != kept_t0 + kept_i.size()) begin
          kept_i.delete();
          kept_q.delete();
          kept_t0 = t;
        end
        kept_i.push_back(shortint'(i_adc));
        kept_q.push_back(shortint'(q_adc));
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // IDEAL DEMODULATOR
  // ---------------------------------------------------------------------------
  // Matched filter at the true timing, frequency and phase of one burst
  class ideal_demod;
    // Sample t derotated by the burst's carrier and phase, weighted by the
    // pulse centred on tk and added to ar, ai
    static function void add_sample(input tx_burst b, input real tp, input real tk,
                                    input longint t, input real xr, input real xi,
                                    inout real ar, inout real ai);
      real ph = -TWO_PI * (frac(b.fc_norm * real'(t)) + frac(b.phase_at((real'(t) - b.t0) / tp)));
      real h = b.pulse.at((real'(t) - tk) / tp);
      ar += (xr * $cos(ph) - xi * $sin(ph)) * h;
      ai += (xr * $sin(ph) + xi * $cos(ph)) * h;
    endfunction

    static function void symbol_at(input real sig_re[], input real sig_im[], input longint t_base,
                                   input tx_burst b, input int k, output real zr, output real zi);
      real tp = b.sym_period();
      real tk = b.t0 + k * tp;
      longint t_lo = longint'($ceil(tk - PULSE_SPAN * tp));
      longint t_hi = longint'($floor(tk + PULSE_SPAN * tp));
      real ar = 0.0;
      real ai = 0.0;
      for (longint t = t_lo; t <= t_hi; t++) begin
        if (t < t_base || t - t_base >= sig_re.size()) continue;
        add_sample(b, tp, tk, t, sig_re[t-t_base], sig_im[t-t_base], ar, ai);
      end
      zr = ar / (tp * b.amp);
      zi = ai / (tp * b.amp);
    endfunction

    // Symbol k of a burst from the samples kept by the signal generator, with
    // the DC offset that the generator added taken out
    static function void kept_symbol(input signal_gen s, input tx_burst b, input int k,
                                     output real zr, output real zi);
      kept_at(s, b, real'(k), zr, zi);
    endfunction

    // The same at any instant u, in symbols from the burst's first UW symbol
    static function void kept_at(input signal_gen s, input tx_burst b, input real u,
                                 output real zr, output real zi);
      real tp = b.sym_period();
      real tk = b.t0 + u * tp;
      longint t_lo = longint'($ceil(tk - PULSE_SPAN * tp));
      longint t_hi = longint'($floor(tk + PULSE_SPAN * tp));
      real ar = 0.0;
      real ai = 0.0;
      for (longint t = t_lo; t <= t_hi; t++) begin
        if (t < s.kept_t0 || t - s.kept_t0 >= s.kept_i.size()) continue;
        add_sample(b, tp, tk, t, real'(s.kept_i[t-s.kept_t0]) - s.dc_re,
                   real'(s.kept_q[t-s.kept_t0]) - s.dc_im, ar, ai);
      end
      zr = ar / (tp * b.amp);
      zi = ai / (tp * b.amp);
    endfunction

    // Payload bit errors of a burst
    static function int bit_errors(input real sig_re[], input real sig_im[], input longint t_base,
                                   input tx_burst b, output int nbits);
      int  nb = bits_per_symbol(b.entry.modulation);
      int  errors = 0;
      int  d0;
      int  d1;
      int  d2;
      real zr;
      real zi;
      nbits = 0;
      for (int n = b.uw_len; n < b.nsym; n++) begin
        int k = (n - b.uw_len) * nb;
        symbol_at(sig_re, sig_im, t_base, b, n, zr, zi);
        decide(b.entry.modulation, n, zr, zi, d0, d1, d2);
        errors += (d0 != b.bits[k]);
        if (nb > 1) errors += (d1 != b.bits[k+1]);
        if (nb > 2) errors += (d2 != b.bits[k+2]);
        nbits += nb;
      end
      return errors;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // EXPECTED RECORDS
  // ---------------------------------------------------------------------------
  class exp_record;
    int carrier;
    int seq;
    bit id_valid;
    int superframe;
    int entry;
    int bank;
    int allowed;  // OK_* mask
    tx_burst burst;  // null for none
    bit check_estimates;
    real t_open;
    string note;

    function string describe();
      return $sformatf(
          "carrier %0d seq %0d sf %0d entry %0d bank %0d expect %s%s",
          carrier,
          seq,
          superframe,
          entry,
          bank,
          outcome_names(
              allowed
          ),
          (note == "") ? "" : {" (", note, ")"}
      );
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // PLAN GENERATOR
  // ---------------------------------------------------------------------------
  class plan_knobs;
    int carriers[$];  // carriers to use
    real periods[$];  // allowed symbol periods in clocks, empty for 20..320
    int rolloff = -1;  // -1 for random
    int modulation = -1;
    bit modulation_turns = 1'b0;  // 0, 1 and 2 in turn on each carrier, from c mod 3
    int uw_len_code = -1;
    int len_min = 64;
    int len_max = 256;
    int short_len_max = 0;  // with a chance, lengths below len_max only up to this
    int ap_min = 0;
    int ap_max = 16;
    real load = 0.3;  // fraction of carrier time in bursts
    int max_bursts = 4;  // per carrier and superframe
    int b2b_percent = 30;  // back to back with no guard
    int payload_rule_percent = 0;  // deliberately too short payload
    int conflict_percent = 0;  // deliberate overlap with the previous burst
    int no_signal_percent = 0;
    int walk_percent = 0;
    bit nco_random = 1'b1;
    bit nco_zero_even = 1'b0;  // even carriers keep NCO 0
    bit llr6_random = 1'b0;
    bit llr6 = 1'b1;
    bit win_track_random = 1'b1;
    bit alternate = 1'b0;  // periods taken in turn by carrier parity
  endclass

  class plan_gen;
    plan_knobs k;
    int sf_len;

    function new(plan_knobs k, int sf_len);
      this.k = k;
      this.sf_len = sf_len;
    endfunction

    // Rates and NCO offsets of the used carriers. Every occupied band stays
    // inside its channel and keeps a gap to its neighbours. The offsets are
    // drawn upwards in frequency, each between the bound set by the carrier
    // below and the highest value that still leaves every carrier above a
    // legal offset, so only an infeasible rate draw needs another attempt.
    function void settings(plan_bank b);
      int order[15] = '{9, 10, 11, 12, 13, 14, 15, 0, 1, 2, 3, 4, 5, 6, 7};
      bit used[16];
      bit fixed_zero[16];
      foreach (k.carriers[i]) used[k.carriers[i]] = 1'b1;
      for (int attempt = 0; attempt < 100; attempt++) begin
        real lo[15];
        real hi[15];
        real rise[15];  // least offset rise from the carrier below
        real top[15];
        bit linked[15];
        real below = 0.0;
        bit ok = 1'b1;

        // RATES
        foreach (k.carriers[i]) begin
          int c = k.carriers[i];
          carrier_setting s = b.cfg[c];
          real p;
          s.enable  = 1'b1;
          s.rolloff = (k.rolloff >= 0) ? k.rolloff : irange(0, 2);
          if (k.alternate && k.periods.size() > 0) p = k.periods[c%k.periods.size()];
          else if (k.periods.size() > 0) p = k.periods[irange(0, k.periods.size()-1)];
          else p = urange(20.0, 320.0);
          s.set_period(p);
          if (BAND_EDGE_HZ - s.half_band_hz() < 0.0) s.rolloff = 0;
          s.llr6 = k.llr6_random ? 1'($urandom_range(1, 0)) : k.llr6;
          s.win_track = k.win_track_random ? 1'($urandom_range(1, 0)) : 1'b1;
          fixed_zero[c] = !k.nco_random || (k.nco_zero_even && c % 2 == 0);
        end

        // BOUNDS
        for (int i = 0; i < 15; i++) begin
          int  c = order[i];
          real room = (BAND_EDGE_HZ - b.cfg[c].half_band_hz()) * 0.95;
          lo[i] = fixed_zero[c] ? 0.0 : -room;
          hi[i] = fixed_zero[c] ? 0.0 : room;
          linked[i] = used[c] && i > 0 && used[order[i-1]];
          rise[i] = linked[i] ? b.cfg[order[i-1]].half_band_hz() + b.cfg[c].half_band_hz() +
              NEIGHBOUR_GAP_HZ - CHANNEL_SPACING_HZ : -1.0e9;
        end
        for (int i = 14; i >= 0; i--) begin
          top[i] = hi[i];
          if (i < 14 && linked[i+1] && top[i+1] - rise[i+1] < top[i]) top[i] = top[i+1] - rise[i+1];
        end

        // OFFSETS
        for (int i = 0; i < 15 && ok; i++) begin
          int c = order[i];
          carrier_setting s = b.cfg[c];
          real floor_hz = lo[i];
          if (!used[c]) continue;
          if (linked[i] && below + rise[i] > floor_hz) floor_hz = below + rise[i];
          if (floor_hz > top[i] + 1.0) ok = 1'b0;
          else if (fixed_zero[c]) s.set_nco_hz(0.0);
          else s.set_nco_hz(urange(floor_hz, (top[i] > floor_hz) ? top[i] : floor_hz));
          below = s.nco_hz();
        end
        if (ok && spectrally_clean(b, used)) return;
      end
      $fatal(1, "plan_gen: no spectrally clean rate assignment");
    endfunction

    static function int adjacent_up(int c);
      if (c == 7) return -1;
      if (c == 15) return 0;
      return c + 1;
    endfunction

    // Bands inside their channels and apart from their neighbours, within 1 Hz
    // for the rounding of the NCO register
    static function bit spectrally_clean(plan_bank b, bit used[16]);
      for (int c = 0; c < 16; c++) begin
        int  u = adjacent_up(c);
        real gap;
        if (!used[c]) continue;
        if (fabs(b.cfg[c].nco_hz()) + b.cfg[c].half_band_hz() > BAND_EDGE_HZ + 1.0) return 1'b0;
        if (u < 0 || !used[u]) continue;
        gap = CHANNEL_SPACING_HZ + b.cfg[u].nco_hz() - b.cfg[u].half_band_hz() -
            b.cfg[c].nco_hz() - b.cfg[c].half_band_hz();
        if (gap < NEIGHBOUR_GAP_HZ - 1.0) return 1'b0;
      end
      return 1'b1;
    endfunction

    function int pick_len(int uw_len);
      int lo = k.len_min;
      int hi = k.len_max;
      if (k.short_len_max > 0 && $urandom_range(1, 0)) hi = k.short_len_max;
      if (lo < uw_len + PAYLOAD_MIN) lo = uw_len + PAYLOAD_MIN;
      if (hi < lo) hi = lo;
      return irange(lo, hi);
    endfunction

    // Entries of one carrier in time order, repeated every superframe
    function void entries(plan_bank b, int c, uw_entry uw_table[8]);
      carrier_setting s = b.cfg[c];
      real p = s.period();
      real sf_sym = real'(sf_len) / p;
      int first_min = FILL_SYMBOLS + 16 + int'($ceil(real'(OPEN_QUIET) / p)) + 1;
      int cursor;
      int limit;
      int busy = 0;
      int n = 0;
      int first_start;
      int prev_start;
      int prev_len;
      bit prev_conflict = 1'b0;
      first_start = first_min + irange(0, 20);
      cursor = first_start;
      limit = int'($floor(sf_sym)) - 2;
      while (n < k.max_bursts) begin
        plan_entry e = new();
        int gap;
        int uwi = irange(0, 7);
        if (k.uw_len_code >= 0) begin
          int tries = 0;
          while (uw_table[uwi].len_code != k.uw_len_code && tries < 100) begin
            uwi = irange(0, 7);
            tries++;
          end
        end
        e.carrier = c;
        e.uw = uwi;
        if (k.modulation_turns) e.modulation = (c + n) % 3;
        else e.modulation = (k.modulation >= 0) ? k.modulation : irange(0, 2);
        e.aperture = irange(k.ap_min, k.ap_max);
        e.length = pick_len(uw_table[uwi].length());
        if (n > 0 && irange(0, 99) < k.payload_rule_percent && !prev_conflict)
          e.length = uw_table[uwi].length() + irange(0, PAYLOAD_MIN - 1);
        e.no_signal = irange(0, 99) < k.no_signal_percent;
        e.walk = irange(0, 99) < k.walk_percent;
        // Keep the carrier at the plan load on average
        gap = int'($floor(e.length * (1.0 / k.load - 1.0) * urange(0.5, 1.5)));
        if (n == 0) gap = 0;
        else if (irange(0, 99) < k.b2b_percent) gap = 0;
        e.start = cursor + gap;
        if (n > 0 && !prev_conflict && irange(0, 99) < k.conflict_percent && e.length > 96) begin
          e.start = prev_start + prev_len - irange(1, 16);
          prev_conflict = 1'b1;
        end else prev_conflict = 1'b0;
        // The burst must end before the first burst of the next superframe starts
        if (real'(e.start + e.length) > sf_sym + first_start - 1) break;
        if (e.start > limit) break;
        b.add(e);
        prev_start = e.start;
        prev_len   = e.length;
        if (!prev_conflict) cursor = e.start + e.length;
        else cursor = prev_start + prev_len;
        n++;
      end
    endfunction

    // Entries of one carrier that load an exact share of one superframe, with
    // lengths drawn from len_min to len_max (the first one given if first_len
    // is set), apertures from 0 to 16 and random gaps. Every burst ends inside
    // the superframe.
    function void loaded(plan_bank b, int c, int len_min, int len_max, real load,
                         uw_entry uw_table[8], int first_len = 0);
      real p = b.cfg[c].period();
      int sf_sym = int'($floor(real'(sf_len) / p));
      int first = FILL_SYMBOLS + 16 + int'($ceil(real'(OPEN_QUIET) / p)) + 1;
      int span = sf_sym - first - 4;
      int busy = int'($floor(load * sf_len / p + 0.5));
      int lens[$];
      int total = 0;
      int idle;
      int cursor;
      real weight[$];
      real weight_sum = 0.0;
      if (len_min == len_max) busy = (busy / len_min) * len_min;
      while (total < busy) begin
        int l = (lens.size() == 0 && first_len > 0) ? first_len : irange(len_min, len_max);
        if (l > busy - total) l = busy - total;
        if (l < 64) begin
          // A short tail joins the previous burst, or takes 64 symbols from it
          if (lens[$] + l <= 4096) lens[$] += l;
          else begin
            lens[$] -= 64 - l;
            lens.push_back(64);
          end
        end else lens.push_back(l);
        total = 0;
        foreach (lens[i]) total += lens[i];
      end
      idle = span - total;
      if (idle < 0) $fatal(1, "plan_gen: load %.2f does not fit carrier %0d", load, c);
      for (int i = 0; i <= lens.size(); i++) begin
        weight.push_back(uniform());
        weight_sum += weight[i];
      end
      cursor = first;
      foreach (lens[i]) begin
        plan_entry e = new(c, 0, lens[i], irange(0, 2), 0, irange(0, 16));
        int uwi = irange(0, 7);
        while (lens[i] - uw_table[uwi].length() < PAYLOAD_MIN) uwi = irange(0, 7);
        e.uw = uwi;
        e.start = cursor + int'($floor(idle * weight[i] / weight_sum));
        cursor = e.start + e.length;
        b.add(e);
      end
    endfunction

    function plan_bank make(uw_entry uw_table[8]);
      plan_bank b = new();
      settings(b);
      foreach (k.carriers[i]) entries(b, k.carriers[i], uw_table);
      b.build();
      return b;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // BURST DRAWS
  // ---------------------------------------------------------------------------
  // Per-burst channel draws within their limits
  class burst_knobs;
    real esn0_db = 20.0;  // nominal for weak carriers
    bit late_edge = 1'b0;  // true start at S + A
    bit force_frac = 1'b0;  // fractional part of the true start set to start_frac
    real start_frac = 0.0;
    real clock_ppm = 0.0;  // symbol clock offset, sign alternating per burst
    real strong_db = 10.0;  // extra on strong carriers
    int strong_mask = 0;  // carriers sent 10 dB stronger
    real gain_step_db = 2.0;  // uniform +- between bursts
    real f_off_max = 0.01;  // fraction of Rs
    bit edge_aperture = 1'b0;  // true start at S - A or S + A
    real walk_cycles = 0.17;  // phase walk over a payload, above 1/8 cycle
    real noise_sigma = 24.0;
    int outside_percent = 0;  // UW start outside the aperture by outside_symbols
    real outside_symbols = 4.0;
  endclass

  // ---------------------------------------------------------------------------
  // SCHEDULE AND RECORD PREDICTION
  // ---------------------------------------------------------------------------
  class sf_span;
    int number;
    real t_start;
    real t_next;
    plan_bank bank;
    int bank_id;
  endclass

  class predictor;
    uw_entry uw_table[8];
    sf_span frames[$];
    tx_burst bursts[16][$];  // tickets per carrier in order, null when none was sent
    exp_record expected[16][$];
    int next_seq[16];
    int plan_errors;
    int ambiguous;  // openings whose outcome depends on when an active bit fell
    burst_knobs bk;
    signal_gen sig;
    longint t_stop;  // openings at or after it are not issued
    int scheduled;  // frames already walked by schedule()
    tx_burst prev_open[16];  // last opened burst of each carrier
    tx_burst last_sent[16];  // last burst of each carrier with signal
    real need_max[16];  // latest feed need of the opened bursts
    int collisions;  // sent bursts that overlap their predecessor

    function new(burst_knobs bk, signal_gen sig);
      this.bk  = bk;
      this.sig = sig;
      reset_epoch();
    endfunction

    function void reset_epoch();
      frames.delete();
      for (int c = 0; c < 16; c++) begin
        bursts[c].delete();
        expected[c].delete();
        next_seq[c]  = 0;
        prev_open[c] = null;
        last_sent[c] = null;
        need_max[c]  = -1.0e30;
      end
      plan_errors = 0;
      ambiguous = 0;
      collisions = 0;
      scheduled = 0;
      t_stop = 64'h7fff_ffff_ffff;
    endfunction

    function void add_frame(int number, real t_start, int sf_len, plan_bank bank, int bank_id);
      sf_span f = new();
      f.number = number;
      f.t_start = t_start;
      f.t_next = t_start + sf_len;
      f.bank = bank;
      f.bank_id = bank_id;
      frames.push_back(f);
    endfunction

    // Draw what is sent in one occurrence. The true start lies within the
    // aperture (half a symbol either way for A = 0) and never before the true
    // end of the carrier's previous sent burst, because two bursts of one
    // carrier on air at once are no valid traffic. A burst that could come
    // within 4 symbols of its predecessor continues that burst's symbol grid
    // with a whole number of free symbols, as the next slot of one terminal
    // would, so no intersymbol interference arises between the two. ceiling
    // is the latest true offset in clocks that leaves the carrier's later
    // bursts room inside their own apertures.
    function void draw(tx_burst b, real ceiling = 1.0e30);
      real p = b.period;
      int a = b.entry.aperture;
      real lo = (a > 0) ? -a : -0.5;
      real hi = (a > 0) ? a : 0.5;
      real cap = (ceiling / p < hi) ? ceiling / p : hi;
      tx_burst prev = last_sent[b.carrier];
      real aligned = -1.0e9;
      real x;
      real gain;
      b.present = !b.entry.no_signal;
      if (cap < lo) cap = lo;
      if (prev != null) aligned = (prev.t0 + prev.nsym * prev.sym_period() - b.t_s) / p;
      if (!b.present || aligned < lo - 4.0) begin
        if (bk.late_edge) x = (hi <= cap) ? hi : cap;
        else if (bk.edge_aperture) x = ($urandom_range(1, 0) && hi <= cap) ? hi : lo;
        else x = urange(lo, cap);
        if (bk.force_frac && b.present) begin
          x = $floor(x) + bk.start_frac;
          if (x < lo) x += 1.0;
          if (x > cap) x -= 1.0;
        end
        // Outside the window, early or late. The early side stays after the
        // previous burst's end, which this branch keeps 4 symbols before lo.
        if (b.present && bk.outside_percent > 0 && irange(0, 99) < bk.outside_percent &&
            bk.outside_symbols <= 4.0) begin
          b.outside = 1'b1;
          if ($urandom_range(1, 0) && a + bk.outside_symbols <= ceiling / p) x = a + bk.outside_symbols;
          else x = -a - bk.outside_symbols;
        end
      end else begin
        int n_min = (lo - aligned > 0.0) ? int'($ceil(lo - aligned - 1.0e-9)) : 0;
        int n_max = int'($floor(cap - aligned + 1.0e-9));
        if (n_min <= n_max && prev.period == p)
          x = aligned + (bk.late_edge ? n_max : irange(n_min, n_max));
        else if (aligned <= cap) x = (aligned > lo) ? aligned : lo;
        else begin
          x = cap;
          b.collides = 1'b1;
          prev.collides = 1'b1;
          collisions++;
        end
      end
      b.delta = int'($floor(x + 0.5));
      if (b.delta > a) b.delta = a;
      if (b.delta < -a) b.delta = -a;
      b.tau = x - b.delta;
      b.f_off = urange(-bk.f_off_max, bk.f_off_max);
      b.phase0 = uniform();
      b.walk_rate = b.entry.walk ?
          (($urandom_range(1, 0) ? 1.0 : -1.0) * bk.walk_cycles / b.payload_symbols()) : 0.0;
      gain = urange(-bk.gain_step_db, bk.gain_step_db);
      b.esn0_db = bk.esn0_db + gain + (bk.strong_mask[b.carrier] ? bk.strong_db : 0.0);
      b.clock_ppm = (b.seq % 2 == 0) ? bk.clock_ppm : -bk.clock_ppm;
      // Es = amp^2 * period per symbol against N0 = sigma^2 per complex sample
      b.amp = $sqrt(undb(b.esn0_db) * bk.noise_sigma * bk.noise_sigma / p);
      b.build(uw_table[b.entry.uw]);
      if (b.present) last_sent[b.carrier] = b;
    endfunction

    // Latest true offset in clocks for a burst ending nominally at t_end, so
    // that every later sent burst of the carrier can start at or after the
    // true end of the one before it. The walk follows the bank of each known
    // superframe and assumes the last one repeats.
    function real offset_ceiling(int fi, int c, int i, real t_end);
      real ceiling = 1.0e30;
      real free_time = 0.0;
      real last_end = t_end;
      real sent_end = t_end;
      int  f = fi;
      int  j = i + 1;
      real sf_len = frames[$].t_next - frames[$].t_start;
      while (f <= frames.size() && free_time < 64.0 * 320.0) begin
        plan_bank bank = frames[(f<frames.size())?f : frames.size()-1].bank;
        real t_frame = (f < frames.size()) ? frames[f].t_start : frames[$].t_next;
        real frame_len = (f < frames.size()) ? frames[f].t_next - frames[f].t_start : sf_len;
        plan_entry e;
        real p;
        real t_s;
        if (j >= bank.per_carrier[c].size() || !bank.cfg[c].enable) begin
          f++;
          j = 0;
          continue;
        end
        e = bank.per_carrier[c][j];
        j++;
        p   = bank.cfg[c].period();
        t_s = t_frame + e.start * p;
        if (t_s >= t_frame + frame_len || e.modulation == 3 || e.aperture > 16 || e.carrier != c)
          continue;
        if (t_s < last_end || e.length - uw_table[e.uw].length() < PAYLOAD_MIN) continue;
        last_end = t_s + e.length * p;
        if (e.no_signal) continue;
        free_time += t_s - sent_end;
        sent_end = last_end;
        if (((e.aperture > 0) ? e.aperture : 0.5) * p + free_time < ceiling)
          ceiling = ((e.aperture > 0) ? e.aperture : 0.5) * p + free_time;
      end
      return ceiling;
    endfunction

    // An entry the block refuses at prefetch
    function bit plan_error(plan_entry e, int c, sf_span f, real t_s);
      return t_s >= f.t_next || e.modulation == 3 || uw_table[e.uw].len_code == 3 ||
          e.aperture > 16 || e.carrier != c;
    endfunction

    // Whether the carrier's active bit is surely high at t because of its
    // last opened burst. A present burst keeps its need until its detection
    // (UW end or later) lowers it to at least the burst's true end; a burst
    // without signal keeps it until its window closes.
    function bit surely_active(tx_burst prev, real t);
      if (prev.present) return t < prev.t0 + (prev.entry.length + 3) * prev.period;
      return t < prev.t_s + (prev.entry.aperture + prev.uw_len) * prev.period;
    endfunction

    // Tickets of the superframes added since the last call, with fates per
    // the design's issue rules
    function void schedule(bit build_signal = 1'b1);
      for (int fi = scheduled; fi < frames.size(); fi++) begin
        sf_span f = frames[fi];
        for (int c = 0; c < 16; c++) begin
          carrier_setting s = f.bank.cfg[c];
          if (!s.enable) continue;
          foreach (f.bank.per_carrier[c][i]) begin
            plan_entry e = f.bank.per_carrier[c][i];
            tx_burst b = new();
            exp_record r = new();
            tx_burst prev = prev_open[c];
            real p = s.period();
            b.carrier = c;
            b.superframe = f.number;
            b.bank_id = f.bank_id;
            b.entry = e;
            b.cfg = s;
            b.uw_len = uw_table[e.uw].length();
            b.period = p;
            b.t_sf = f.t_start;
            b.t_s = f.t_start + e.start * p;
            b.t_open = b.t_s - (e.aperture + FILL_SYMBOLS) * p;
            b.t_end = b.t_s + e.length * p;
            b.need_end = b.t_open + (2 * FILL_SYMBOLS + 2 * e.aperture + 2 + e.length) * p;
            if (plan_error(e, c, f, b.t_s)) begin
              plan_errors++;
              continue;
            end
            if (b.t_open >= real'(t_stop)) continue;
            b.seq = next_seq[c]++;
            b.cold = b.t_open >= need_max[c] + LANE_DRAIN;
            r.carrier = c;
            r.seq = b.seq;
            r.id_valid = 1'b1;
            r.superframe = f.number % (1 << 24);
            r.entry = e.index;
            r.bank = f.bank_id;
            r.burst = null;
            r.t_open = b.t_open;
            if (prev != null && b.t_s < prev.t_end) begin
              r.allowed = OK_PLAN_CONFLICT;
              r.note = "starts before the end of the previous opened burst";
            end else if (prev != null && !prev.cfg.same_chain(s) && !b.cold) begin
              if (!surely_active(prev, b.t_open)) begin
                ambiguous++;
                r.note = "chain settings change while the carrier may be active";
              end else r.note = "chain settings change while the carrier is active";
              r.allowed = OK_PLAN_CONFLICT;
            end else if (e.length - b.uw_len < PAYLOAD_MIN) begin
              r.allowed = OK_PAYLOAD_RULE;
            end else begin
              prev_open[c] = b;
              if (b.need_end > need_max[c]) need_max[c] = b.need_end;
              draw(b, offset_ceiling(fi, c, i, b.t_end));
              r.burst = b;
              r.check_estimates = b.present && !b.outside;
              r.allowed = (b.present && !b.outside) ? OK_DETECTED : OK_MISSED;
              if (b.present && build_signal) sig.add(b);
            end
            bursts[c].push_back(r.burst);
            expected[c].push_back(r);
          end
        end
      end
      scheduled = frames.size();
    endfunction

    // Opening instants of every entry of the known superframes
    function void openings(output real t[$]);
      t.delete();
      foreach (frames[fi]) begin
        sf_span f = frames[fi];
        for (int c = 0; c < 16; c++) begin
          if (!f.bank.cfg[c].enable) continue;
          foreach (f.bank.per_carrier[c][i]) begin
            plan_entry e = f.bank.per_carrier[c][i];
            real p = f.bank.cfg[c].period();
            t.push_back(f.t_start + (e.start - e.aperture - FILL_SYMBOLS) * p);
          end
        end
      end
    endfunction

    // Earliest opening after a time
    function longint quiet_stop(real after);
      real t[$];
      real best = 1.0e30;
      openings(t);
      foreach (t[i]) if (t[i] > after && t[i] < best) best = t[i];
      return longint'($floor(best));
    endfunction

    // First instant from a time on with no opening within guard clocks of it
    function longint quiet_instant(real after, real guard);
      real t[$];
      real at = after;
      bit moved = 1'b1;
      openings(t);
      while (moved) begin
        moved = 1'b0;
        foreach (t[i]) begin
          if (fabs(t[i] - at) <= guard) begin
            at = t[i] + guard + 1.0;
            moved = 1'b1;
          end
        end
      end
      return longint'($ceil(at));
    endfunction

    // Bank of the superframe that holds an instant, -1 outside the known ones
    function int bank_at(real t);
      foreach (frames[i]) if (t >= frames[i].t_start && t < frames[i].t_next) return frames[i].bank_id;
      return -1;
    endfunction

    function int total_expected();
      int n = 0;
      for (int c = 0; c < 16; c++) n += expected[c].size();
      return n;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // FRONT END
  // ---------------------------------------------------------------------------
  // DC loop and power meter of the input, sample by sample from the first
  // sample after reset, as the front-end note gives them
  class fe_model;
    longint dc[2];  // 16.16 on the 16-bit scale
    longint dc_next[2];
    longint block_sum[2];
    int block_count;
    int update_wait;  // samples until a computed update corrects
    int gear;
    int dwell;
    int window_k;
    int window_count;
    longint window_sum;
    longint window_end[$];  // sample index of each window's last sample
    longint window_mean[$];

    function new();
      dc = '{0, 0};
      dc_next = '{0, 0};
      block_sum = '{0, 0};
      block_count = 0;
      update_wait = 0;
      gear = 0;
      dwell = 0;
      window_count = 0;
      window_sum = 0;
    endfunction

    static function int clamp(int v, int lo, int hi);
      return (v < lo) ? lo : (v > hi) ? hi : v;
    endfunction

    static function longint sat16(longint v);
      return (v > 32767) ? 32767 : (v < -32768) ? -32768 : v;
    endfunction

    // Rounded estimate on the 16-bit scale, as it corrects a sample
    function longint dc_round(int rail);
      return (dc[rail] + 32768) >>> 16;
    endfunction

    // Sample t with the FE_CTRL fields in effect for it
    function void step(longint t, int x_i, int x_q, int dc_shift, bit dc_freeze, int power_log2);
      int x[2] = '{x_i, x_q};
      longint y[2];
      int target = clamp(dc_shift, 8, 24) - 8;
      if (update_wait > 0) begin
        update_wait--;
        if (update_wait == 0) dc = dc_next;
      end
      for (int r = 0; r < 2; r++) y[r] = sat16(16 * longint'(x[r]) - dc_round(r));

      // DC blocks of 256 samples
      for (int r = 0; r < 2; r++) block_sum[r] += x[r];
      block_count++;
      if (block_count == 256) begin
        if (!dc_freeze) begin
          if (gear > target) gear = target;
          for (int r = 0; r < 2; r++) begin
            longint diff = (block_sum[r] <<< 12) - dc[r];
            dc_next[r] = dc[r] + (diff >>> gear);
          end
          update_wait = 3;
          dwell++;
          if (gear < target && dwell >= (1 << gear)) begin
            gear++;
            dwell = 0;
          end
        end
        block_sum = '{0, 0};
        block_count = 0;
      end

      // Power windows of 2^k output samples
      if (window_count == 0) window_k = clamp(power_log2, 4, 20);
      window_sum += y[0] * y[0] + y[1] * y[1];
      window_count++;
      if (window_count == (1 << window_k)) begin
        window_end.push_back(t);
        window_mean.push_back(window_sum >>> window_k);
        window_sum = 0;
        window_count = 0;
      end
    endfunction

    // Next window start after sample t, from the window now open
    function longint next_window_start(longint t);
      if (window_count == 0) return t + 1;
      return t + (longint'(1) << window_k) - window_count + 1;
    endfunction
  endclass
endpackage
