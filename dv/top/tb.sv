`timescale 1ns / 1ps

module tb;
  import sd_pkg::*;
  import sd_model_pkg::*;
  import sd_tb_env_pkg::*;
  import sd_top_pkg::*;

  logic clk = 1'b0;
  always #7.8125 clk = !clk;

  sd_tb_top_if top_if (.clk(clk));
  sd_tb_apb_if apb_if (.clk(clk));
  sd_tb_axi_if axi_if (.clk(clk));

  top_env   env;
  feature_tests tests;
  longint   max_cycles;
  longint   cycles;
  int       dump_carrier;

  sd_bdm u_dut (
      .i_clk           (clk),
      .i_rst_n         (top_if.rst_n),
      .i_adc_i         (top_if.adc_i),
      .i_adc_q         (top_if.adc_q),
      .i_sf_strobe     (top_if.sf_strobe),
      .i_psel          (apb_if.psel),
      .i_penable       (apb_if.penable),
      .i_pwrite        (apb_if.pwrite),
      .i_paddr         (apb_if.paddr),
      .i_pwdata        (apb_if.pwdata),
      .i_pstrb         (apb_if.pstrb),
      .o_prdata        (apb_if.prdata),
      .o_pready        (apb_if.pready),
      .o_pslverr       (apb_if.pslverr),
      .o_awid          (axi_if.awid),
      .o_awaddr        (axi_if.awaddr),
      .o_awlen         (axi_if.awlen),
      .o_awsize        (axi_if.awsize),
      .o_awburst       (axi_if.awburst),
      .o_awcache       (axi_if.awcache),
      .o_awprot        (axi_if.awprot),
      .o_awvalid       (axi_if.awvalid),
      .i_awready       (axi_if.awready),
      .o_wdata         (axi_if.wdata),
      .o_wstrb         (axi_if.wstrb),
      .o_wlast         (axi_if.wlast),
      .o_wvalid        (axi_if.wvalid),
      .i_wready        (axi_if.wready),
      .i_bid           (axi_if.bid),
      .i_bresp         (axi_if.bresp),
      .i_bvalid        (axi_if.bvalid),
      .o_bready        (axi_if.bready),
      .o_irq           (top_if.irq),
      .o_carrier_active(top_if.carrier_active)
  );

  bind sd_bdm sd_tb_port_checker u_port_checker (.*);

  // TIME BASE MIRROR
  always @(posedge clk) begin
    if (top_if.rst_n !== 1'b1) top_if.now <= 0;
    else top_if.now <= top_if.now + 1;
  end

  // ADC
  always @(negedge clk) begin
    int i_adc;
    int q_adc;
    if (env != null) begin
      if (env.adc != null) env.adc.sample(top_if.now, i_adc, q_adc);
      else env.sig.sample(top_if.now, i_adc, q_adc);
      top_if.adc_i <= 12'(i_adc);
      top_if.adc_q <= 12'(q_adc);
    end
  end

  // ACTIVE BITS
  always @(posedge clk) begin
    if (env != null && env.counting) begin
      env.window_cycles++;
      for (int c = 0; c < 16; c++) if (top_if.carrier_active[c] === 1'b1) env.active_cycles[c]++;
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    cycles++;
    if (cycles > max_cycles) begin
      $display("ERROR: watchdog, %0d cycles", cycles);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    string name;
    top_if.rst_n = 1'b0;
    axi_if.rst_n = 1'b0;
    top_if.adc_i = '0;
    top_if.adc_q = '0;
    top_if.sf_strobe = 1'b0;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    env   = new(top_if, apb_if, axi_if);
    tests = new(env, name);
    env.start();
    // Lane tap on request
    if ($test$plusargs("tap")) begin
      lane_tap::enabled = 1'b1;
      env.sig.keep = 1'b1;
      if ($value$plusargs("dump_carrier=%d", dump_carrier)) lane_tap::dump_open(dump_carrier);
    end
    tests.run();
    if ($test$plusargs("tap")) tests.diagnose_errors();
    env.summary(name);
    if (env.passed()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
