  // ---------------------------------------------------------------------------
  // FRONT END AT THE PORTS
  // ---------------------------------------------------------------------------
  fe_pattern fe_adc;
  fe_model fe_ref;
  longint fe_ctrl_from[$];  // first sample of each FE_CTRL value
  int unsigned fe_ctrl_value[$];
  longint fe_stepped;
  int fe_checks;

  // Model up to sample t, each sample with the FE_CTRL value in effect for it
  function void fe_advance(longint t);
    while (fe_stepped < t) begin
      int unsigned ctrl = FE_CTRL_RESET;
      fe_stepped++;
      foreach (fe_ctrl_from[i]) if (fe_ctrl_from[i] <= fe_stepped) ctrl = fe_ctrl_value[i];
      fe_ref.step(fe_stepped, fe_adc.value(0, fe_stepped), fe_adc.value(1, fe_stepped),
                  int'(ctrl[4:0]), ctrl[5], int'(ctrl[12:8]));
    end
  endfunction

  task automatic fe_restart(int offset_i, int offset_q);
    fe_adc.offset_before = '{offset_i, offset_q};
    fe_adc.t_change = 64'h7fff_ffff_ffff_ffff;
    env.reset(8, 1'b1);
    fe_ref = new();
    fe_ctrl_from.delete();
    fe_ctrl_value.delete();
    fe_stepped = -1;
  endtask

  // FE_CTRL written clear of window starts and DC block ends, so the effect
  // does not hang on the exact clock
  task automatic fe_ctrl(int unsigned value);
    int unsigned rdata;
    bit slverr;
    longint w;
    forever begin
      longint t = env.top.now;
      longint next_start;
      fe_advance(t);
      next_start = fe_ref.next_window_start(t) - (t + 3);
      if (next_start >= 6 && next_start <= (1 << fe_ref.window_k) - 6 && (t + 3) % 256 > 16 &&
          (t + 3) % 256 < 232)
        break;
      env.clocks(1);
    end
    env.apb.access(1'b1, REG_FE_CTRL, value, 4'hf, rdata, slverr, w);
    if (slverr) env.error("FE_CTRL write refused");
    fe_ctrl_from.push_back(w + 1);
    fe_ctrl_value.push_back(value);
    fe_advance(w + 1);
    if (fe_ref.window_count < 4 || fe_ref.block_count < 4 || fe_ref.block_count > 252)
      env.error($sformatf("FE_CTRL write at %0d too close to a window start or block end", w));
  endtask

  // FE_POWER holds the mean of the last window that ended. A window that
  // ended up to 40 clocks before the read may or may not show yet.
  task automatic fe_check_power(string what);
    int unsigned v;
    bit slverr;
    longint t;
    int last_sure = -1;
    bit ok;
    env.apb.access(1'b0, REG_FE_POWER, 0, 4'h0, v, slverr, t);
    fe_advance(t);
    foreach (fe_ref.window_end[n]) if (fe_ref.window_end[n] < t - 40) last_sure = n;
    ok = (last_sure < 0) ? (v == 0) : (v == fe_ref.window_mean[last_sure]);
    for (int n = last_sure + 1; n < fe_ref.window_end.size(); n++)
      if (fe_ref.window_end[n] <= t && v == fe_ref.window_mean[n]) ok = 1'b1;
    fe_checks++;
    if (!ok)
      env.error($sformatf(
                "%s: FE_POWER %0d at %0d, model %0d (window ending at %0d, %0d windows)",
                what,
                v,
                t,
                (last_sure < 0) ? 0 : fe_ref.window_mean[last_sure],
                (last_sure < 0) ? -1 : fe_ref.window_end[last_sure],
                fe_ref.window_end.size()
                ));
  endtask

  task automatic fe_check_dc(string what);
    int unsigned v;
    int unsigned expected;
    bit slverr;
    longint t;
    env.apb.access(1'b0, REG_FE_DC, 0, 4'h0, v, slverr, t);
    fe_advance(t);
    expected = {16'(fe_ref.dc[1] >>> 16), 16'(fe_ref.dc[0] >>> 16)};
    fe_checks++;
    if (v != expected)
      env.error($sformatf("%s: FE_DC 0x%08x at %0d, model 0x%08x", what, v, t, expected));
  endtask

  task automatic fe_checks_spread(string what, int count, int gap_max);
    repeat (count) begin
      env.clocks($urandom_range(gap_max, 8));
      fe_check_power(what);
      fe_check_dc(what);
    end
  endtask

  task automatic fe_wait_after_window_end(int clocks);
    fe_advance(env.top.now);
    env.wait_time(fe_ref.next_window_start(env.top.now) - 1 + clocks);
  endtask

  task automatic fe_check_irq(bit status, bit irq, string what);
    int unsigned v;
    env.apb.rd(REG_IRQ_STATUS, v);
    env.clocks(3);
    fe_checks++;
    if (v != (32'(status) << IRQ_POWER_READY) || env.top.irq !== irq)
      env.error($sformatf("%s: IRQ_STATUS 0x%0x, o_irq %b, expected POWER_READY %0d alone and o_irq %0d",
                          what, v, env.top.irq, status, irq));
  endtask

  // DC estimate, power windows, POWER_LOG2 and its clamp, DC_FREEZE and
  // DC_SHIFT, POWER_READY and its enable, all read through the registers
  // against the front-end model, then the same after a reset in mid-window
  task automatic fe_test();
    int unsigned v;
    fe_adc = new();
    env.adc = fe_adc;
    fe_restart(61, -82);
    fe_check_power("after reset");
    fe_check_dc("after reset");
    env.apb.rd(REG_FE_CTRL, v);
    if (v != FE_CTRL_RESET) env.error($sformatf("FE_CTRL 0x%0x after reset", v));

    // Reset values, windows of 4096
    env.wait_time(12000);
    fe_checks_spread("POWER_LOG2 12", 10, 3000);
    if (fe_ref.dc[0] != (longint'(16 * 61) <<< 16) || fe_ref.dc[1] != (longint'(-16 * 82) <<< 16))
      env.error("model: DC estimate is not the offset");

    // Windows of 64, and 3 clamped to 16
    fe_ctrl(32'h0000_0615);
    fe_checks_spread("POWER_LOG2 6", 12, 300);
    fe_ctrl(32'h0000_0315);
    fe_checks_spread("POWER_LOG2 3", 12, 300);
    fe_ctrl(32'h0000_0a15);
    env.clocks(3000);
    fe_checks_spread("POWER_LOG2 10", 6, 1500);

    // POWER_READY, and o_irq through its enable only
    env.apb.wr(REG_IRQ_ENABLE, 0);
    fe_wait_after_window_end(100);
    env.apb.wr(REG_IRQ_STATUS, 32'h3ff);
    fe_check_irq(1'b0, 1'b0, "cleared after a window end");
    fe_wait_after_window_end(100);
    fe_check_irq(1'b1, 1'b0, "window ended, enables 0");
    env.apb.wr(REG_IRQ_ENABLE, 32'h3bf);
    fe_check_irq(1'b1, 1'b0, "enables without POWER_READY");
    env.apb.wr(REG_IRQ_ENABLE, 32'h40);
    fe_check_irq(1'b1, 1'b1, "POWER_READY enabled");
    fe_wait_after_window_end(100);
    env.apb.wr(REG_IRQ_STATUS, 32'h40);
    fe_check_irq(1'b0, 1'b0, "POWER_READY cleared");
    fe_wait_after_window_end(100);
    fe_check_irq(1'b1, 1'b1, "next window ended");
    env.apb.wr(REG_IRQ_STATUS, 32'h40);
    env.apb.wr(REG_IRQ_ENABLE, 0);

    // Frozen DC estimate while the offset moves
    fe_ctrl(32'h0000_0a35);
    fe_adc.offset_after = '{-200, 150};
    fe_adc.t_change = ((env.top.now + 2048) / 256 + 1) * 256;
    env.wait_time(fe_adc.t_change + 3000);
    fe_checks_spread("DC_FREEZE", 8, 1500);

    // Released with DC_SHIFT 8, so the next block's mean is taken whole
    fe_ctrl(32'h0000_0a08);
    env.clocks(3000);
    fe_checks_spread("DC_SHIFT 8", 8, 1500);
    if (fe_ref.dc[0] != (longint'(-16 * 200) <<< 16) || fe_ref.dc[1] != (longint'(16 * 150) <<< 16))
      env.error("model: DC estimate is not the new offset");

    // Reset in mid-window, then the reset values again
    fe_restart(-30, 45);
    fe_check_power("after the second reset");
    fe_check_dc("after the second reset");
    env.apb.rd(REG_FE_CTRL, v);
    if (v != FE_CTRL_RESET) env.error($sformatf("FE_CTRL 0x%0x after the second reset", v));
    env.wait_time(9000);
    fe_checks_spread("after the second reset", 6, 2000);
    $display("front end: %0d register checks, %0d windows in the last run", fe_checks,
             fe_ref.window_end.size());
    env.adc = null;
  endtask
