// Whole-chip netlist started from X: known control outputs after reset, ID and STATUS at their reset values.
`timescale 1ns / 1ps

module tb_reset;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 64;

  logic clk = 1'b0;
  always #7.8125 clk = !clk;

  logic rst_n;
  logic [11:0] adc_i;
  logic [11:0] adc_q;
  logic sf_strobe;
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic irq;
  logic [15:0] carrier_active;

  sd_bdm u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_adc_i         (adc_i),
      .i_adc_q         (adc_q),
      .i_sf_strobe     (sf_strobe),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
      .o_awid          (awid),
      .o_awaddr        (awaddr),
      .o_awlen         (awlen),
      .o_awsize        (awsize),
      .o_awburst       (awburst),
      .o_awcache       (awcache),
      .o_awprot        (awprot),
      .o_awvalid       (awvalid),
      .i_awready       (awready),
      .o_wdata         (wdata),
      .o_wstrb         (wstrb),
      .o_wlast         (wlast),
      .o_wvalid        (wvalid),
      .i_wready        (wready),
      .i_bid           (bid),
      .i_bresp         (bresp),
      .i_bvalid        (bvalid),
      .o_bready        (bready),
      .o_irq           (irq),
      .o_carrier_active(carrier_active)
  );

  // CONTROL OUTPUTS
  // The AXI payloads (awaddr, wdata, wlast and the like) may stay unknown
  // while their valid is low, as AXI allows, so they are checked only while
  // it is high.
  wire [32+5+16+1-1:0] control = {prdata, pready, pslverr, awvalid, wvalid, bready, carrier_active, irq};
  wire [4+32+8+3+2+4+3-1:0] aw_payload = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
  wire [64+8+1-1:0] w_payload = {wdata, wstrb, wlast};

  int errors = 0;

  task automatic check_known(input string phase);
    if ($isunknown(control) || awvalid && $isunknown(aw_payload) || wvalid && $isunknown(w_payload)) begin
      errors++;
      $display("ERROR %s at %0t: prdata=%h pready=%b pslverr=%b awvalid=%b wvalid=%b wlast=%b bready=%b carrier_active=%b irq=%b",
               phase, $time, prdata, pready, pslverr, awvalid, wvalid, wlast, bready, carrier_active, irq);
    end
  endtask

  // Reset values of ID and STATUS (interface specification, Register map)
  localparam logic [31:0] ID_RESET = 32'h5344_0100;
  localparam logic [31:0] STATUS_RESET = 32'h0000_0001;

  task automatic apb_read(input logic [15:0] address, input logic [31:0] expected);
    @(negedge clk);
    psel = 1'b1;
    paddr = address;
    @(negedge clk);
    penable = 1'b1;
    while (pready !== 1'b1) begin
      check_known("apb read");
      @(negedge clk);
      if (errors > 20) return;
    end
    check_known("apb read");
    $display("read %h: prdata=%h pslverr=%b", address, prdata, pslverr);
    if (prdata !== expected || pslverr !== 1'b0) begin
      errors++;
      $display("ERROR read %h at %0t: expected prdata=%h pslverr=0", address, $time, expected);
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    rst_n = 1'b0;
    adc_i = '0;
    adc_q = '0;
    sf_strobe = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    awready = 1'b1;
    wready = 1'b1;
    bid = '0;
    bresp = '0;
    bvalid = 1'b0;

    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");
    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end
    apb_read(16'h0000, ID_RESET);
    apb_read(16'h0008, STATUS_RESET);
    repeat (8) begin
      @(negedge clk);
      check_known("after reads");
    end

    if ($isunknown({aw_payload, w_payload}))
      $display("note: AXI payload unknown with valid low: awaddr=%h wdata=%h wlast=%b", awaddr, wdata, wlast);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
