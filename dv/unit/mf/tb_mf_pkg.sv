// Stimulus classes of the matched-filter testbench.
package tb_mf_pkg;
  import sd_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam int SPAN = 8;  // transmit pulse reach in symbols either side
  localparam int PRE_SYMBOLS = 12;  // signal ahead of a cold opening

  function automatic real rrc(real t, real beta);
    real x;
    x = 4.0 * beta * t;
    if (t < 1.0e-9 && t > -1.0e-9) return 1.0 - beta + 4.0 * beta / PI;
    if (x * x > 1.0 - 1.0e-7 && x * x < 1.0 + 1.0e-7) begin
      return beta / $sqrt(2.0) *
          ((1.0 + 2.0 / PI) * $sin(PI / (4.0 * beta)) + (1.0 - 2.0 / PI) * $cos(PI / (4.0 * beta)));
    end
    return ($sin(
        PI * t * (1.0 - beta)
    ) + x * $cos(
        PI * t * (1.0 + beta)
    )) / (PI * t * (1.0 - x * x));
  endfunction

  function automatic real beta_of(rolloff_t rolloff);
    case (rolloff)
      ROLLOFF_20: return 0.20;
      ROLLOFF_25: return 0.25;
      default: return 0.35;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // BURST
  // ---------------------------------------------------------------------------
  class burst_plan;
    int open_at;  // input ordinal of the opening sample
    bit cold;
    real tau;  // symbol instants lie tau symbols after the opening grid
    real base;  // instant of symbol 0 in input samples
    real sym_from;  // symbols cover [sym_from, sym_to) in input samples
    real sym_to;
    seq_t ticket;
    burst_desc_t desc;
    int corr_at;  // on-time symbols after the opening item, -1 for none
    real corr_error;  // added to the ideal step, symbols
    bit corr_late;
    int payload_rel;  // payload end in on-time symbols after the opening item
    // filled in while running
    bit opened;
    sym_num_t open_sym;
    bit corr_sent;
    int corr_cycle;
    logic signed [15:0] step;
    sym_num_t payload_end;
    int seams;
    int late_pulses;
    sym_num_t seam_sym;

    function new(int open_at, bit cold, real tau, seq_t ticket);
      this.open_at = open_at;
      this.cold = cold;
      this.tau = tau;
      this.ticket = ticket;
      this.corr_at = -1;
      this.corr_error = 0.0;
      this.corr_late = 0;
      this.payload_rel = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // CARRIER
  // ---------------------------------------------------------------------------
  class carrier_plan;
    int ch;
    carrier_t carrier;
    int unsigned sym_inc;
    int unsigned sym_period;  // consistent with sym_inc for a random decimation
    real sps;
    real sps_tx;  // transmit symbol period in input samples
    rolloff_t rolloff;
    real beta;
    real amp;
    int kp;
    int ki;
    int length;  // input samples to send
    burst_plan bursts[$];
    int sent;
    int block_left;

    // transmit symbols, in time order
    real sym_time[$];
    real sym_re[$];
    real sym_im[$];
    int reach_first;

    function new(int ch, int lane, real sps_wanted, rolloff_t rolloff, real amp);
      this.ch = ch;
      this.carrier = carrier_t'(lane * LANE_CHANNELS + ch);
      this.sym_inc = $rtoi(33554432.0 / sps_wanted + 0.5);
      this.sps = 33554432.0 / real'(sym_inc);
      this.sym_period = $rtoi(8.0 * real'(1 << $urandom_range(0, 3)) * sps * 65536.0 + 0.5);
      this.sps_tx = sps;
      this.rolloff = rolloff;
      this.beta = beta_of(rolloff);
      this.amp = amp;
      this.kp = 2;
      this.ki = 12;
      this.sent = 0;
      this.block_left = 0;
      this.reach_first = 0;
    endfunction

    function burst_plan add_burst(int open_at, bit cold, real tau, seq_t ticket);
      burst_plan b;
      b = new(open_at, cold, tau, ticket);
      b.base = real'(open_at) + tau * sps;
      bursts.push_back(b);
      return b;
    endfunction

    // Burst b's symbols run until the next burst's symbols start at 'until'
    function void set_span(int index, real from_time, real to_time);
      bursts[index].sym_from = from_time;
      bursts[index].sym_to   = to_time;
    endfunction

    function void make_desc(burst_plan b);
      b.desc = '0;
      b.desc.seq = b.ticket;
      b.desc.carrier = carrier;
      b.desc.superframe = SF_W'($urandom);
      b.desc.entry = ENTRY_W'($urandom);
      b.desc.bank = 1'($urandom);
      b.desc.modulation = MOD_QPSK;
      b.desc.length_m1 = LEN_M1_W'($urandom_range(63, 4095));
      b.desc.uw_index = UW_IDX_W'($urandom);
      b.desc.uw_length = UW_LEN_64;
      b.desc.aperture = APERTURE_W'($urandom_range(0, 16));
      b.desc.cfg.enable = 1'b1;
      b.desc.cfg.nco_freq = NCO_W'($urandom);
      b.desc.cfg.sym_period = sym_period;
      b.desc.cfg.sym_inc = SYM_INC_W'(sym_inc);
      b.desc.cfg.rolloff = rolloff;
      b.desc.cfg.tim_kp_shift = 4'(kp);
      b.desc.cfg.tim_ki_shift = 4'(ki);
      b.desc.cfg.car_kp_shift = 4'($urandom);
      b.desc.cfg.car_ki_shift = 4'($urandom);
      b.desc.cfg.win_tan = WIN_TAN_W'($urandom);
      b.desc.cfg.win_track = 1'($urandom);
      b.desc.cfg.llr6 = 1'($urandom);
    endfunction

    // QPSK symbols of every burst over its span
    function void build();
      foreach (bursts[i]) begin
        int k0;
        int k1;
        make_desc(bursts[i]);
        k0 = $rtoi($floor((bursts[i].sym_from - bursts[i].base) / sps_tx)) + 1;
        k1 = $rtoi($floor((bursts[i].sym_to - bursts[i].base) / sps_tx));
        for (int k = k0; k <= k1; k++) begin
          real t;
          t = bursts[i].base + real'(k) * sps_tx;
          if (t >= bursts[i].sym_from && t < bursts[i].sym_to) begin
            sym_time.push_back(t);
            sym_re.push_back($urandom_range(0, 1) ? amp : -amp);
            sym_im.push_back($urandom_range(0, 1) ? amp : -amp);
          end
        end
      end
    endfunction

    // Transmit signal at input ordinal n, rounded to the sample format
    function cplx_t sample (int n);
      real   acc_re;
      real   acc_im;
      real   reach;
      cplx_t out;
      acc_re = 0.0;
      acc_im = 0.0;
      reach  = real'(SPAN) * sps_tx;
      while (reach_first < sym_time.size() && sym_time[reach_first] < real'(n) - reach) begin
        reach_first++;
      end
      for (int k = reach_first; k < sym_time.size() && sym_time[k] <= real'(n) + reach; k++) begin
        real g;
        g = rrc((real'(n) - sym_time[k]) / sps_tx, beta);
        acc_re += sym_re[k] * g;
        acc_im += sym_im[k] * g;
      end
      out.re = sample_t'($rtoi(acc_re + (acc_re >= 0.0 ? 0.5 : -0.5)));
      out.im = sample_t'($rtoi(acc_im + (acc_im >= 0.0 ? 0.5 : -0.5)));
      return out;
    endfunction

    // Burst whose opening is the latest at or before input ordinal n
    function int burst_at(int n);
      int found;
      found = -1;
      foreach (bursts[i]) if (bursts[i].open_at <= n) found = i;
      return found;
    endfunction
  endclass

endpackage
