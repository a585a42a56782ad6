`timescale 1ns / 1ps

module tb;
  import sd_pkg::*;
  import det_tb_pkg::*;

  logic   clk = 1'b0;
  det_env env;

  always #7.8125 clk = !clk;

  det_if vif (.clk(clk));

  sd_det u_dut (
      .i_clk     (clk),
      .i_rst_n   (vif.rst_n),
      .i_item    (vif.item),
      .i_open    (vif.open),
      .i_desc    (vif.desc),
      .i_uw_table(vif.uw_table),
      .i_active  (vif.active),
      .o_det     (vif.det),
      .o_miss    (vif.miss),
      .o_note    (vif.note)
  );

  // Search and queue paths reached, read from the design as coverage
  int forward_steps;
  int forward_better;
  int late_from_fifth;
  int better_steps;
  int full_push_pop;
  int open_at_reset = -1;

  always @(posedge clk) begin
    if (!vif.rst_n && env != null && env.reset_done && open_at_reset < 0) begin
      open_at_reset = 0;
      for (int c = 0; c < LANE_CHANNELS; c++) open_at_reset += int'(u_dut.count_r[c]);
    end
    if (vif.rst_n) begin
      if (u_dut.t_step && u_dut.forward_r) forward_steps++;
      if (u_dut.t_better && u_dut.forward_r) forward_better++;
      if (u_dut.t_better) better_steps++;
      if (u_dut.t_done && u_dut.t_count == 3'd5) late_from_fifth++;
      if (u_dut.open_push && u_dut.count_r[u_dut.open_channel] == 2'd2 && u_dut.t_pop &&
          u_dut.t_channel == u_dut.open_channel)
        full_push_pop++;
    end
  end

  initial begin
    env = new(vif);
    env.build();
    env.run();
    $display(
        "search: %0d steps after a new best, %0d of them better, %0d better in all, %0d ended on the fifth position",
        forward_steps, forward_better, better_steps, late_from_fifth);
    $display("queue: %0d pushes into a full queue in the clock of its pop", full_push_pop);
    if (env.mode == "edges" && (late_from_fifth == 0 || forward_better == 0))
      env.error("search paths not reached");
    if (env.mode == "aligned" && full_push_pop == 0)
      env.error("full queue push and pop not reached");
    if (env.mode == "reset") begin
      $display("bursts open when the reset came: %0d", open_at_reset);
      if (open_at_reset <= 0) env.error("reset met no open burst");
    end
    env.report();
    $finish;
  end
endmodule
