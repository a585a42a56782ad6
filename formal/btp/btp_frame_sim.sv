// Random stimulus for the plan switch harness, so its properties also run in Verilator.
module btp_frame_sim;
  import sd_pkg::*;

  localparam int unsigned CLOCKS = 50_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic run = 1'b0;
  logic ext = 1'b0;
  logic [3:0] len = '0;
  logic [3:0] delay = '0;
  logic strobe = 1'b0;
  logic switch_req = 1'b0;
  win_req_t win = '0;
  logic rd_en = 1'b0;
  logic rd_bank = 1'b0;
  logic [ENTRY_W-1:0] rd_entry = '0;
  logic cfg_rd = 1'b0;
  carrier_t cfg_carrier = '0;

  btp_frame_fv u_fv (
      .clk           (clk),
      .run_in        (run),
      .ext_in        (ext),
      .len_in        (len),
      .delay_in      (delay),
      .strobe_in     (strobe),
      .switch_in     (switch_req),
      .win_in        (win),
      .rd_en_in      (rd_en),
      .rd_bank_in    (rd_bank),
      .rd_entry_in   (rd_entry),
      .cfg_rd_in     (cfg_rd),
      .cfg_carrier_in(cfg_carrier)
  );

  int unsigned switches = 0;
  logic acked = 1'b0;
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    ext   = 1'($urandom);
    len   = 4'($urandom);
    delay = 4'($urandom);
    // inputs change just after a rising edge and hold for the clock
    for (int unsigned t = 0; t < CLOCKS; t++) begin
      @(posedge clk);
      #1;
      if (u_fv.switched) switches++;
      if (t > 3) run = 1'b1;
      strobe = ($urandom % 8) == 0;
      switch_req = ($urandom % 16) == 0;
      rd_en = 1'($urandom);
      rd_bank = 1'($urandom);
      rd_entry = ENTRY_W'($urandom);
      cfg_rd = 1'($urandom);
      cfg_carrier = carrier_t'($urandom);
      if (acked) begin
        win.req = 1'b0;
      end else if (!win.req && ($urandom % 4) == 0) begin
        win.req   = 1'b1;
        win.write = 1'($urandom);
        win.addr  = {1'b0, 13'($urandom)};
        win.wdata = $urandom;
      end
      acked = u_fv.win_rsp.ack;
    end
    $display("btp_frame_sim: seed %0d ext %0d len %0d delay %0d, %0d switches", seed, ext, len,
             delay, switches);
    if (switches == 0) $fatal(1, "btp_frame_sim: no switch happened");
    $finish;
  end

endmodule
