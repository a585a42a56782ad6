// Burst generator and real-valued carrier loop model for the tracker testbench.
package trk_model_pkg;
  import sd_pkg::*;
  import sd_tb_math_pkg::bits_of;
  import sd_tb_hdr_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real TAN_SCALE = 16384.0;  // win_tan, unsigned 2.14
  // Wider loop gains of QPSK symbols whose index from the UW start is below GEAR_END
  localparam int GEAR_END = 64;
  localparam int GEAR_P = 1;  // Kp 2^-(kp - 1)
  localparam int GEAR_I = 2;  // Ki 2^-(ki - 2)

  function automatic burst_hdr_t header_of(input tb_hdr_t hdr);
    return '{
        carrier: hdr.desc.carrier,
        desc: '{
            seq: hdr.desc.seq,
            modulation: hdr.desc.modulation,
            length_m1: hdr.desc.length_m1,
            uw_length: hdr.desc.uw_length,
            llr6: hdr.desc.cfg.llr6
        },
        trk: '{
            car_kp_shift: hdr.desc.cfg.car_kp_shift,
            car_ki_shift: hdr.desc.cfg.car_ki_shift,
            win_tan: hdr.desc.cfg.win_tan,
            win_track: hdr.desc.cfg.win_track
        },
        freq: hdr.freq,
        phase: hdr.phase,
        phase_payload: hdr.phase_payload,
        timing: hdr.timing,
        amplitude: hdr.amplitude,
        snr_db: hdr.snr_db,
        metric: hdr.metric,
        start_offset: hdr.start_offset,
        llr_mant: hdr.llr_mant,
        llr_exp: hdr.llr_exp
    };
  endfunction

  function automatic real wrap_cycles(input real value);
    return value - $floor(value + 0.5);
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = (real'($urandom()) + 1.0) / 4294967297.0;
    u2 = real'($urandom()) / 4294967296.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  // Nominal point of a label in cycles, before the pi/2-BPSK turn j^n
  function automatic real point_angle(input mod_t modulation, input int label);
    int gray_to_k[8] = '{0, 1, 3, 2, 7, 6, 4, 5};
    case (modulation)
      MOD_BPSK: return 0.125 + 0.5 * real'(label);
      MOD_8PSK: return real'(gray_to_k[label]) / 8.0;
      default: begin
        real re;
        real im;
        re = 1.0 - 2.0 * real'((label >> 1) & 1);
        im = 1.0 - 2.0 * real'(label & 1);
        return $atan2(im, re) / (2.0 * PI);
      end
    endcase
  endfunction

  // Register value of tan(m) after the clamp below tan(pi/M)
  function automatic real window_tan(input mod_t modulation, input int win_tan);
    real limit;
    case (modulation)
      MOD_BPSK: return real'(win_tan) / TAN_SCALE;
      MOD_8PSK: limit = $ceil($tan(PI / 8.0) * TAN_SCALE) - 1.0;
      default:  limit = $ceil($tan(PI / 4.0) * TAN_SCALE) - 1.0;
    endcase
    return ((real'(win_tan) < limit) ? real'(win_tan) : limit) / TAN_SCALE;
  endfunction

  class trk_burst;
    // settings
    int carrier;
    mod_t modulation = MOD_QPSK;
    int uw_len = 64;
    int count = 256;  // payload symbols
    real amplitude = 8000.0;
    real esn0_db = 10.0;
    bit noiseless = 0;
    real phase0 = 0.0;  // cycles at the first payload symbol
    real freq = 0.0;  // cycles per symbol
    real phase_error = 0.0;  // estimate minus truth
    real freq_error = 0.0;
    real walk[];  // extra phase per symbol, cycles
    real outlier[];  // symbol phase from the loop's window reference, cycles
    real excursion[];  // phase added to single symbols, cycles
    int kp = 5;
    int ki = 10;
    int win_tan = 9459;  // 30 degrees
    bit track = 1;
    int drop_at = -1;  // item that ends the burst as dropped

    // stimulus
    int label[];
    real truth[];  // carrier phase per symbol, cycles
    int in_re[];
    int in_im[];
    tb_hdr_t hdr;

    // model
    real m_rotation[];  // derotation phase, cycles, with the pi/2-BPSK turn
    real m_re[];
    real m_im[];
    bit m_accept[];
    real m_margin[];  // degrees inside the window edge, negative outside
    real m_theta[];
    real m_nu[];
    real m_offset[];
    real m_error[];  // phase error e, cycles
    real m_slice_margin[];  // degrees from the nearest decision boundary
    bit m_gear[];
    int m_taken[];  // decision the loop follows where it differs from m_accept, -1 none

    function int items();
      return (drop_at >= 0) ? drop_at + 1 : count;
    endfunction

    function int index_of(int i);
      return uw_len + i;
    endfunction

    function void generate_stimulus();
      real sigma;
      sigma = amplitude / $sqrt(2.0 * $pow(10.0, esn0_db / 10.0));
      label = new[count];
      truth = new[count];
      in_re = new[count];
      in_im = new[count];
      if (walk.size() != count) begin
        walk = new[count];
        foreach (walk[i]) walk[i] = 0.0;
      end
      if (outlier.size() != count) begin
        outlier = new[count];
        foreach (outlier[i]) outlier[i] = 0.0;
      end
      if (excursion.size() != count) begin
        excursion = new[count];
        foreach (excursion[i]) excursion[i] = 0.0;
      end
      hdr = '0;
      hdr.desc.seq = 16'($urandom());
      hdr.desc.carrier = carrier_t'(carrier);
      hdr.desc.superframe = 24'($urandom());
      hdr.desc.entry = 10'($urandom());
      hdr.desc.modulation = modulation;
      hdr.desc.length_m1 = 12'(uw_len + count - 1);
      hdr.desc.cfg.car_kp_shift = 4'(kp);
      hdr.desc.cfg.car_ki_shift = 4'(ki);
      hdr.desc.cfg.win_tan = 16'(win_tan);
      hdr.desc.cfg.win_track = track;
      hdr.desc.cfg.llr6 = 1'($urandom());
      hdr.freq = 16'($rtoi(round((freq + freq_error) * 65536.0)));
      hdr.phase = 16'($urandom());
      hdr.phase_payload = 16'($rtoi(round(wrap_cycles(phase0 + phase_error) * 65536.0)));
      hdr.timing = 16'($urandom());
      hdr.amplitude = 16'($rtoi(round(amplitude)));
      hdr.snr_db = 16'($urandom());
      hdr.metric = 16'($urandom());
      hdr.llr_mant = 16'($urandom());
      hdr.llr_exp = 5'($urandom());
      hdr.desc.uw_length = (uw_len == 32) ? UW_LEN_32 : (uw_len == 48) ? UW_LEN_48 : UW_LEN_64;
      hdr.start_offset = 16'(-uw_len);
      model_init();
      for (int i = 0; i < count; i++) begin
        real angle;
        real re;
        real im;
        label[i] = $urandom_range((1 << bits_of(modulation)) - 1, 0);
        truth[i] = phase0 + freq * real'(i) + walk[i];
        // an outlier is placed against the loop's own window reference
        if (outlier[i] != 0.0) begin
          real relative;
          real limit;
          // kept 1.5 degrees inside the decision region of its own point
          limit = 0.5 / real'(1 << bits_of(modulation)) - 1.5 / 360.0;
          relative = outlier[i] - mdl_offset;
          if (relative > limit || relative < -limit) begin
            real window_edge;
            real against;
            relative = (relative > 0.0) ? limit : -limit;
            // A clamped outlier can land on the window edge, where the design's
            // table phases may decide either way. It is moved 1.5 degrees inside.
            window_edge = mdl_m_deg / 360.0;
            against = relative + mdl_offset;
            if (against < 0.0) against = -against;
            if (against > window_edge - 1.5 / 360.0 && against < window_edge + 1.5 / 360.0)
              relative = ((relative + mdl_offset > 0.0) ? 1.0 : -1.0) * (window_edge - 1.5 / 360.0)
                  - mdl_offset;
          end
          angle = point_angle(modulation, label[i]) + mdl_theta + relative;
        end else angle = point_angle(modulation, label[i]) + truth[i] + excursion[i];
        if (modulation == MOD_BPSK) angle += 0.25 * real'(index_of(i) % 4);
        re = amplitude * $cos(2.0 * PI * angle);
        im = amplitude * $sin(2.0 * PI * angle);
        if (!noiseless) begin
          re += sigma * gauss();
          im += sigma * gauss();
        end
        in_re[i] = saturate($rtoi(round(re)));
        in_im[i] = saturate($rtoi(round(im)));
        if (i < m_rotation.size()) model_step(i);
      end
    endfunction

    static function real round(real value);
      return $floor(value + 0.5);
    endfunction

    static function int saturate(int value);
      if (value > 32767) return 32767;
      if (value < -32768) return -32768;
      return value;
    endfunction

    // Loop of the design notes in real arithmetic, on the quantized stimulus
    real mdl_theta;
    real mdl_nu;
    real mdl_offset;
    real mdl_tan;
    real mdl_m_deg;
    real mdl_gain_p;
    real mdl_gain_i;
    real mdl_gear_p;
    real mdl_gear_i;
    real mdl_amp;

    function bit geared(int i);
      return modulation == MOD_QPSK && index_of(i) < GEAR_END;
    endfunction

    // Geared gain 2^-(k - step), limited to 2^p for the amplitude a = m 2^p (1 <= m < 2)
    function real geared_gain(int k, int step);
      int p = 0;
      int shift;
      while (2.0 ** (p + 1) <= mdl_amp) p++;
      shift = k - step;
      if (shift < -p) shift = -p;
      return $pow(2.0, -real'(shift));
    endfunction

    function void model_init();
      int n;
      n = (drop_at >= 0) ? drop_at : count;
      m_rotation = new[n];
      m_re = new[n];
      m_im = new[n];
      m_accept = new[n];
      m_margin = new[n];
      m_theta = new[n];
      m_nu = new[n];
      m_offset = new[n];
      m_error = new[n];
      m_slice_margin = new[n];
      m_gear = new[n];
      m_taken = new[n];
      foreach (m_taken[i]) m_taken[i] = -1;
      mdl_theta = real'($signed(hdr.phase_payload)) / 65536.0;
      mdl_nu = real'($signed(hdr.freq)) / 65536.0;
      mdl_offset = 0.0;
      mdl_tan = window_tan(modulation, win_tan);
      mdl_m_deg = $atan(mdl_tan) * 180.0 / PI;
      mdl_gain_p = $pow(2.0, -real'(kp));
      mdl_gain_i = $pow(2.0, -real'(ki));
      mdl_amp = real'(hdr.amplitude == 0 ? 1 : hdr.amplitude);
      mdl_gear_p = geared_gain(kp, GEAR_P);
      mdl_gear_i = geared_gain(ki, GEAR_I);
    endfunction

    function void model_step(int i);
      real rotation;
      real zr;
      real zi;
      real best;
      real dr;
      real di;
      real w0r;
      real w0i;
      real wr;
      real wi;
      real error;
      real angle;
      real slice_deg;
      real gain_p;
      real gain_i;
      bit accept;
      gain_p = geared(i) ? mdl_gear_p : mdl_gain_p;
      gain_i = geared(i) ? mdl_gear_i : mdl_gain_i;
      rotation = mdl_theta;
      if (modulation == MOD_BPSK) rotation += 0.25 * real'(index_of(i) % 4);
      zr   = in_re[i] * $cos(2.0 * PI * rotation) + in_im[i] * $sin(2.0 * PI * rotation);
      zi   = in_im[i] * $cos(2.0 * PI * rotation) - in_re[i] * $sin(2.0 * PI * rotation);
      best = -1.0e30;
      for (int l = 0; l < (1 << bits_of(modulation)); l++) begin
        real a;
        real c;
        a = point_angle(modulation, l);
        c = zr * $cos(2.0 * PI * a) + zi * $sin(2.0 * PI * a);
        if (c > best) begin
          best = c;
          dr   = $cos(2.0 * PI * a);
          di   = $sin(2.0 * PI * a);
        end
      end
      w0r = zr * dr + zi * di;
      w0i = zi * dr - zr * di;
      error = w0i / (2.0 * PI * mdl_amp);
      wr = w0r * $cos(2.0 * PI * mdl_offset) - w0i * $sin(2.0 * PI * mdl_offset);
      wi = w0r * $sin(2.0 * PI * mdl_offset) + w0i * $cos(2.0 * PI * mdl_offset);
      angle = $atan2(wi, wr) * 180.0 / PI;
      m_rotation[i] = rotation;
      m_theta[i] = mdl_theta;
      m_nu[i] = mdl_nu;
      m_offset[i] = mdl_offset;
      m_re[i] = zr;
      m_im[i] = zi;
      m_error[i] = error;
      slice_deg = $atan2(w0i, w0r) * 180.0 / PI;
      if (slice_deg < 0.0) slice_deg = -slice_deg;
      m_slice_margin[i] = 180.0 / real'(1 << bits_of(modulation)) - slice_deg;
      m_gear[i] = geared(i);
      m_accept[i] = ((wi < 0.0 ? -wi : wi) <= mdl_tan * wr);
      m_margin[i] = mdl_m_deg - ((angle < 0.0) ? -angle : angle);
      accept = (m_taken[i] < 0) ? m_accept[i] : 1'(m_taken[i]);
      if (accept) begin
        mdl_nu += gain_i * error;
        mdl_theta += mdl_nu + gain_p * error;
        mdl_offset = track ? 0.0 : mdl_offset + gain_p * error;
      end else begin
        mdl_theta += mdl_nu;
      end
    endfunction

    function real gain_p_of(int i);
      return m_gear[i] ? mdl_gear_p : mdl_gain_p;
    endfunction

    function real gain_i_of(int i);
      return m_gear[i] ? mdl_gear_i : mdl_gain_i;
    endfunction

    function bit has_gear();
      return geared(0);
    endfunction

    // Runs the loop again from symbol i with the other window decision there
    function void model_branch(int i, bit accept);
      m_taken[i] = accept;
      mdl_theta = m_theta[i];
      mdl_nu = m_nu[i];
      mdl_offset = m_offset[i];
      for (int k = i; k < m_rotation.size(); k++) model_step(k);
    endfunction

  endclass

endpackage
