  // ---------------------------------------------------------------------------
  // LLR SCALE AT THE PORTS
  // ---------------------------------------------------------------------------
  // QPSK and pi/2-BPSK bursts at Es/N0 5 dB in both LLR widths. The model's
  // LLR of every payload bit is 2 Es/N0 / q times the max-log metric of its
  // matched filter output from the same ADC samples (q = 0.25 for 6 bits and
  // 1 for 4 bits), which is K / q with the true amplitude and noise. The
  // slope of the block's LLRs on the model's, over bits that the model puts
  // within 0.6 of full scale, must lie within the Es/N0 estimate's fixed
  // tolerance of 1.5 dB (0.71 to 1.41), because the block scales by its
  // estimates. 8PSK bursts are sent too and left out of the slope.
  task automatic llr_scale_test();
    plan_knobs k = all_carriers();
    rec_item r[$];
    tx_burst t[$];
    real num[2][2];  // [LLR6][pi/2-BPSK, QPSK]
    real den[2][2];
    int bursts[2][2];
    longint used[2][2];
    real slope_min[2][2];
    real slope_max[2][2];
    k.periods = '{32.0, 64.0};
    k.uw_len_code = 2;
    k.len_min = 200;
    k.len_max = 400;
    k.max_bursts = 3;
    k.llr6_random = 1'b1;
    env.bk.esn0_db = 5.0;
    env.bk.gain_step_db = 0.0;
    env.bk.strong_mask = 0;
    env.sb.strict_bits = 1'b0;
    env.mem.aw_stall = 10;
    env.mem.w_stall = 10;
    env.mem.b_stall = 10;
    env.reset(8, 1'b1);
    env.sig.keep = 1'b1;
    knob_run(k, (frames > 0) ? frames : 2);
    for (int w = 0; w < 2; w++)
      for (int m = 0; m < 2; m++) begin
        slope_min[w][m] = 1.0e9;
        slope_max[w][m] = -1.0e9;
      end
    detected(epoch_first, r, t);
    foreach (r[i]) begin
      int  w = t[i].cfg.llr6;
      int  m = t[i].entry.modulation;
      int  nb = bits_per_symbol(m);
      real q = w ? 0.25 : 1.0;
      real full = w ? 31.0 : 7.0;
      real scale = 2.0 * undb(t[i].esn0_db) / q;
      real burst_num = 0.0;
      real burst_den = 0.0;
      if (m == 2 || r[i].llr.size() != t[i].llr_count()) continue;
      for (int s = 0; s < t[i].payload_symbols(); s++) begin
        int  n = t[i].uw_len + s;
        real yr;
        real yi;
        ideal_demod::kept_symbol(env.sig, t[i], n, yr, yi);
        for (int j = 0; j < nb; j++) begin
          real model = scale * maxlog_llr(m, n, yr, yi, j);
          if (fabs(model) > 0.6 * full) continue;
          burst_num += real'(r[i].llr[s*nb+j]) * model;
          burst_den += model * model;
          used[w][m]++;
        end
      end
      if (burst_den <= 0.0) continue;
      bursts[w][m]++;
      num[w][m] += burst_num;
      den[w][m] += burst_den;
      if (burst_num / burst_den < slope_min[w][m]) slope_min[w][m] = burst_num / burst_den;
      if (burst_num / burst_den > slope_max[w][m]) slope_max[w][m] = burst_num / burst_den;
    end
    for (int w = 0; w < 2; w++)
      for (int m = 0; m < 2; m++) begin
        string what = $sformatf("%0d-bit LLRs of %s", w ? 6 : 4, m ? "QPSK" : "pi/2-BPSK");
        real slope = (den[w][m] > 0.0) ? num[w][m] / den[w][m] : 0.0;
        $display("%s: slope %.3f on the model over %0d bits of %0d bursts, bursts %.3f to %.3f",
                 what, slope, used[w][m], bursts[w][m], slope_min[w][m], slope_max[w][m]);
        env.figure($sformatf("top_llr_scale_llr%0d_mod%0d", w ? 6 : 4, m), slope, "0.71 to 1.41");
        if (bursts[w][m] < 4) env.error($sformatf("%s: only %0d bursts", what, bursts[w][m]));
        else if (slope < 0.71 || slope > 1.41)
          env.error($sformatf("%s: LLR scale %.3f of the model's", what, slope));
      end
  endtask
