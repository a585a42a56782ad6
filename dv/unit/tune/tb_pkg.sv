// Stimulus classes of the sd_tune testbench.
package tb_pkg;

  import sd_pkg::*;

  localparam real CHANNEL_RATE = 8.0e6;
  localparam real TWO_PI = 6.283185307179586;

  // Symbol periods (clocks, 16.16) that select each decimation
  function automatic logic [PERIOD_W-1:0] period_of(input int decim);
    case (decim)
      0: return 32'd30 << 16;
      1: return 32'd60 << 16;
      2: return 32'd120 << 16;
      3: return 32'd240 << 16;
      default: return 32'd320 << 16;
    endcase
  endfunction

  function automatic logic signed [NCO_W-1:0] nco_of(input real freq_hz);
    return NCO_W'($rtoi(freq_hz / CHANNEL_RATE * 4294967296.0));
  endfunction

  // Sum of complex tones on one channel, continuous in channel-sample time
  class tone_source;
    real freq [$];
    real amp  [$];
    real phase[$];

    function void add(real freq_hz, real amplitude);
      freq.push_back(freq_hz);
      amp.push_back(amplitude);
      phase.push_back(TWO_PI * real'($urandom_range(0, 999)) / 1000.0);
    endfunction

    function void clear();
      freq.delete();
      amp.delete();
      phase.delete();
    endfunction

    function cplx_t sample (longint unsigned index);
      real   re;
      real   im;
      cplx_t value;
      re = 0.0;
      im = 0.0;
      foreach (freq[i]) begin
        real angle;
        angle = TWO_PI * freq[i] * real'(index) / CHANNEL_RATE + phase[i];
        re += amp[i] * $cos(angle);
        im += amp[i] * $sin(angle);
      end
      value.re = to_sample(re);
      value.im = to_sample(im);
      return value;
    endfunction

    static function sample_t to_sample(real value);
      if (value > 32767.0) return 16'sh7fff;
      if (value < -32768.0) return 16'sh8000;
      return sample_t'($rtoi(value + ((value >= 0.0) ? 0.5 : -0.5)));
    endfunction
  endclass

  // Descriptor expected at the marker: the plan position, the enable and the
  // NCO frequency are read by no unit after sd_tune and leave as zero.
  function automatic burst_desc_t marker_desc(burst_desc_t desc);
    burst_desc_t value = desc;
    value.superframe = '0;
    value.entry = '0;
    value.bank = 1'b0;
    value.cfg.enable = 1'b0;
    value.cfg.nco_freq = '0;
    return value;
  endfunction

  // Random burst descriptor for a carrier and rate
  class desc_gen;
    int unsigned next_seq[NUM_CARRIERS];

    function burst_desc_t make(carrier_t carrier, int decim, real freq_hz);
      burst_desc_t desc;
      desc = '0;
      desc.seq = seq_t'(next_seq[carrier]);
      next_seq[carrier]++;
      desc.carrier = carrier;
      desc.superframe = SF_W'($urandom);
      desc.entry = ENTRY_W'($urandom);
      desc.bank = 1'($urandom);
      desc.modulation = mod_t'(next_seq[carrier] % 3);
      desc.length_m1 = LEN_M1_W'($urandom_range(63, 4095));
      desc.uw_index = UW_IDX_W'($urandom);
      desc.uw_length = uw_len_t'((next_seq[carrier] + carrier) % 3);
      desc.aperture = APERTURE_W'($urandom_range(0, 16));
      desc.cfg.enable = 1'b1;
      desc.cfg.nco_freq = nco_of(freq_hz);
      desc.cfg.sym_period = period_of(decim);
      desc.cfg.sym_inc = SYM_INC_W'($urandom);
      desc.cfg.rolloff = rolloff_t'((next_seq[carrier] + 1) % 3);
      desc.cfg.win_tan = WIN_TAN_W'($urandom);
      // fields that only travel, filled from the random ones to keep the draws
      desc.cfg.tim_kp_shift = desc.cfg.win_tan[3:0];
      desc.cfg.tim_ki_shift = desc.cfg.win_tan[7:4];
      desc.cfg.car_kp_shift = desc.cfg.win_tan[11:8];
      desc.cfg.car_ki_shift = desc.cfg.win_tan[15:12];
      desc.cfg.win_track = desc.length_m1[0];
      desc.cfg.llr6 = desc.length_m1[1];
      return desc;
    endfunction
  endclass

endpackage
