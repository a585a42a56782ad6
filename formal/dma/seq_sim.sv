// Random stimulus for the record ordering harness, so its properties also run in Verilator.
module seq_sim;
  import sd_dma_pkg::*;

  localparam int unsigned CLOCKS = 50_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic ticket_valid = 1'b0;
  logic ticket_carrier = 1'b0;
  logic ticket_other_drop = 1'b0;
  logic miss_valid = 1'b0;
  logic miss_carrier = 1'b0;
  logic [SLOT_W-1:0] miss_slot = '0;
  logic axi_valid = 1'b0;
  logic axi_carrier = 1'b0;
  logic [SLOT_W-1:0] axi_slot = '0;
  logic take = 1'b0;
  logic ack = 1'b0;
  logic sw_read = 1'b0;

  seq_harness u_harness (
      .i_clk              (clk),
      .i_ticket_valid     (ticket_valid),
      .i_ticket_carrier   (ticket_carrier),
      .i_ticket_other_drop(ticket_other_drop),
      .i_miss_valid       (miss_valid),
      .i_miss_carrier     (miss_carrier),
      .i_miss_slot        (miss_slot),
      .i_axi_valid        (axi_valid),
      .i_axi_carrier      (axi_carrier),
      .i_axi_slot         (axi_slot),
      .i_take             (take),
      .i_ack              (ack),
      .i_sw_read          (sw_read)
  );

  int unsigned pops = 0;
  int unsigned seed;

  // inputs change just after a rising edge and hold for the clock
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    for (int unsigned t = 0; t < CLOCKS; t++) begin
      @(posedge clk);
      #1;
      if (u_harness.pop) pops++;
      ticket_valid = ($urandom % 3) == 0;
      ticket_carrier = 1'($urandom);
      ticket_other_drop = ($urandom % 4) == 0;
      miss_valid = ($urandom % 4) == 0;
      miss_carrier = 1'($urandom);
      miss_slot = SLOT_W'($urandom);
      axi_valid = ($urandom % 3) == 0;
      axi_carrier = 1'($urandom);
      axi_slot = SLOT_W'($urandom);
      take = 1'($urandom);
      ack = 1'($urandom);
      sw_read = ($urandom % 3) != 0;
    end
    $display("seq_sim: seed %0d, %0d records", seed, pops);
    if (pops == 0) $fatal(1, "seq_sim: no record left the sequencer");
    $finish;
  end

endmodule
