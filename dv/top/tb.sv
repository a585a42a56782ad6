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

`ifdef SD_TWIN
  // TWIN
  // A second block on the same input nets, with its outputs compared with
  // the DUT's on every clock from the second clock of the first reset. Its
  // flops and RAM models start from values of their own, so an output that
  // differs was formed from state that had not been set.
  logic [31:0] twin_prdata;
  logic        twin_pready;
  logic        twin_pslverr;
  logic [ 3:0] twin_awid;
  logic [31:0] twin_awaddr;
  logic [ 7:0] twin_awlen;
  logic [ 2:0] twin_awsize;
  logic [ 1:0] twin_awburst;
  logic [ 3:0] twin_awcache;
  logic [ 2:0] twin_awprot;
  logic        twin_awvalid;
  logic [63:0] twin_wdata;
  logic [ 7:0] twin_wstrb;
  logic        twin_wlast;
  logic        twin_wvalid;
  logic        twin_bready;
  logic        twin_irq;
  logic [15:0] twin_carrier_active;
  bit          twin_armed;
  longint      twin_clocks;  // clocks compared
  longint      twin_loose;  // clocks with a payload apart outside its valid

  sd_bdm u_twin (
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
      .o_prdata        (twin_prdata),
      .o_pready        (twin_pready),
      .o_pslverr       (twin_pslverr),
      .o_awid          (twin_awid),
      .o_awaddr        (twin_awaddr),
      .o_awlen         (twin_awlen),
      .o_awsize        (twin_awsize),
      .o_awburst       (twin_awburst),
      .o_awcache       (twin_awcache),
      .o_awprot        (twin_awprot),
      .o_awvalid       (twin_awvalid),
      .i_awready       (axi_if.awready),
      .o_wdata         (twin_wdata),
      .o_wstrb         (twin_wstrb),
      .o_wlast         (twin_wlast),
      .o_wvalid        (twin_wvalid),
      .i_wready        (axi_if.wready),
      .i_bid           (axi_if.bid),
      .i_bresp         (axi_if.bresp),
      .i_bvalid        (axi_if.bvalid),
      .o_bready        (twin_bready),
      .o_irq           (twin_irq),
      .o_carrier_active(twin_carrier_active)
  );

  function automatic void twin_port(inout string diff, inout bit loose, input bit defined,
                                    input string name, input logic [63:0] dut,
                                    input logic [63:0] twin);
    if (dut === twin) return;
    if (defined) diff = {diff, $sformatf(" %s DUT 0x%0h twin 0x%0h", name, dut, twin)};
    else loose = 1'b1;
  endfunction

  // Control outputs are compared in every clock, and a payload only where
  // its channel defines it: AW with AWVALID, W with WVALID, PSLVERR in the
  // access phase with PREADY, PRDATA there on a read. A payload outside
  // those clocks is the protocol's don't-care and is only counted.
  always @(posedge clk) begin
    string diff;
    bit    loose;
    bit    apb_done;
    bit    apb_read;
    bit    aw;
    bit    w;
    if (top_if.rst_n === 1'b0) twin_armed <= 1'b1;
    if (twin_armed) begin
      diff = "";
      loose = 1'b0;
      apb_done = apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1;
      apb_read = apb_done && apb_if.pwrite === 1'b0;
      aw = axi_if.awvalid === 1'b1;
      w = axi_if.wvalid === 1'b1;

      twin_port(diff, loose, 1'b1, "o_pready", 64'(apb_if.pready), 64'(twin_pready));
      twin_port(diff, loose, 1'b1, "o_awvalid", 64'(axi_if.awvalid), 64'(twin_awvalid));
      twin_port(diff, loose, 1'b1, "o_wvalid", 64'(axi_if.wvalid), 64'(twin_wvalid));
      twin_port(diff, loose, 1'b1, "o_bready", 64'(axi_if.bready), 64'(twin_bready));
      twin_port(diff, loose, 1'b1, "o_irq", 64'(top_if.irq), 64'(twin_irq));
      twin_port(diff, loose, 1'b1, "o_carrier_active", 64'(top_if.carrier_active),
                64'(twin_carrier_active));

      twin_port(diff, loose, apb_done, "o_pslverr", 64'(apb_if.pslverr), 64'(twin_pslverr));
      twin_port(diff, loose, apb_read, "o_prdata", 64'(apb_if.prdata), 64'(twin_prdata));

      twin_port(diff, loose, aw, "o_awid", 64'(axi_if.awid), 64'(twin_awid));
      twin_port(diff, loose, aw, "o_awaddr", 64'(axi_if.awaddr), 64'(twin_awaddr));
      twin_port(diff, loose, aw, "o_awlen", 64'(axi_if.awlen), 64'(twin_awlen));
      twin_port(diff, loose, aw, "o_awsize", 64'(axi_if.awsize), 64'(twin_awsize));
      twin_port(diff, loose, aw, "o_awburst", 64'(axi_if.awburst), 64'(twin_awburst));
      twin_port(diff, loose, aw, "o_awcache", 64'(axi_if.awcache), 64'(twin_awcache));
      twin_port(diff, loose, aw, "o_awprot", 64'(axi_if.awprot), 64'(twin_awprot));

      twin_port(diff, loose, w, "o_wdata", axi_if.wdata, twin_wdata);
      twin_port(diff, loose, w, "o_wstrb", 64'(axi_if.wstrb), 64'(twin_wstrb));
      twin_port(diff, loose, w, "o_wlast", 64'(axi_if.wlast), 64'(twin_wlast));

      twin_clocks <= twin_clocks + 1;
      if (loose) twin_loose <= twin_loose + 1;
      if (diff != "") begin
        $display("ERROR: twin differs at %0t, clock %0d from the first reset (time base %0d):%s",
                 $time, twin_clocks, top_if.now, diff);
        $display("ERROR: inputs then: i_rst_n %b, psel penable pwrite %b%b%b, paddr 0x%0h, pwdata 0x%0h, pstrb 0x%0h, awready %b, wready %b, bvalid %b, bid %0d, bresp %0d, sf_strobe %b",
                 top_if.rst_n, apb_if.psel, apb_if.penable, apb_if.pwrite, apb_if.paddr,
                 apb_if.pwdata, apb_if.pstrb, axi_if.awready, axi_if.wready, axi_if.bvalid,
                 axi_if.bid, axi_if.bresp, top_if.sf_strobe);
        $display("TEST FAILED");
        $finish;
      end
    end
  end
`endif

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
`ifdef SD_TWIN
    $display("twin: %0d clocks compared, outputs equal, payloads apart outside their valid in %0d",
             twin_clocks, twin_loose);
    if (twin_clocks == 0) env.error("twin compared no clock");
`endif
    if ($test$plusargs("tap")) tests.diagnose_errors();
    env.summary(name);
    if (env.passed()) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
