// RAM wrappers mapped onto the SRAM macros, compared with the flop model.
`timescale 1ns / 1ps

module ram_map_pair #(
    parameter int unsigned WORDS = 1024,
    parameter int unsigned WIDTH = 64,
    parameter bit TWO_PORT = 1'b0,
    parameter int unsigned SEED = 1,
    parameter int unsigned CYCLES = 4000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors,
    output int   o_reads
);
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam bit FULL_MASK = TWO_PORT && WORDS <= 64;  // 2P 64x32 has no bit mask

  logic wen;
  logic ren;
  logic [ADDR_W-1:0] waddr;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;
  logic [WIDTH-1:0] mapped;
  logic [WIDTH-1:0] model;
  logic [2:0] read_r;

  if (TWO_PORT) begin : g_tp
    sd_ram_tp #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_mapped (
        .i_clk  (i_clk),
        .i_wen  (wen),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_wmask(wmask),
        .i_ren  (ren),
        .i_raddr(raddr),
        .o_rdata(mapped)
    );
  end else begin : g_sp
    sd_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_mapped (
        .i_clk  (i_clk),
        .i_en   (wen || ren),
        .i_we   (wen),
        .i_addr (wen ? waddr : raddr),
        .i_wdata(wdata),
        .i_wmask(wmask),
        .o_rdata(mapped)
    );
  end

  sd_ram_model #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_model (
      .i_clk  (i_clk),
      .i_wen  (wen),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask),
      .i_ren  (ren),
      .i_raddr(wen && !TWO_PORT ? waddr : raddr),
      .o_rdata(model)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word[i+:32] = $urandom;
    return word;
  endfunction

  // Every word is written once in full, then reads and masked writes mix.
  int seed = SEED;
  initial begin
    o_done = 1'b0;
    o_errors = 0;
    o_reads = 0;
    wen = 1'b0;
    ren = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '0;
    void'($urandom(seed));
    for (int a = 0; a < WORDS; a++) begin
      @(negedge i_clk);
      wen = 1'b1;
      ren = 1'b0;
      waddr = ADDR_W'(a);
      wdata = random_word();
      wmask = '1;
    end
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge i_clk);
      wen = $urandom_range(0, 2) == 0;
      ren = TWO_PORT ? $urandom_range(0, 1) == 0 : !wen && $urandom_range(0, 3) != 0;
      waddr = ADDR_W'($urandom_range(0, WORDS - 1));
      raddr = ADDR_W'($urandom_range(0, WORDS - 1));
      if (wen && ren && raddr == waddr) raddr = raddr == ADDR_W'(WORDS - 1) ? '0 : raddr + 1'b1;
      wdata = random_word();
      wmask = FULL_MASK ? '1 : random_word();
    end
    @(negedge i_clk);
    wen = 1'b0;
    ren = 1'b0;
    repeat (4) @(negedge i_clk);
    o_done = 1'b1;
  end

  // Read data is compared on every clock once a read has reached the output.
  always @(posedge i_clk) begin
    read_r <= {read_r[1:0], ren};
    if (read_r[1] === 1'b1) begin
      o_reads <= o_reads + 1;
      if (mapped !== model) begin
        o_errors <= o_errors + 1;
        if (o_errors < 5)
          $display("ERROR %0dx%0d %s at %0t: mapped %h, model %h", WORDS, WIDTH, TWO_PORT ? "tp" : "sp",
                   $time, mapped, model);
      end
    end
  end
endmodule

module tb_ram_map;
  localparam int unsigned CONFIGS = 13;

  logic clk = 1'b0;
  always #5 clk = !clk;

  logic [CONFIGS-1:0] done;
  int errors[CONFIGS];
  int reads[CONFIGS];

  // The arrays of the units, then deeper and wider ones for several rows
  ram_map_pair #(.WORDS(1024), .WIDTH(64), .TWO_PORT(0), .SEED(1)) u_sp_1024x64 (clk, done[0], errors[0], reads[0]);
  ram_map_pair #(.WORDS(1024), .WIDTH(46), .TWO_PORT(0), .SEED(2)) u_sp_1024x46 (clk, done[1], errors[1], reads[1]);
  ram_map_pair #(.WORDS(64), .WIDTH(64), .TWO_PORT(0), .SEED(3)) u_sp_64x64 (clk, done[2], errors[2], reads[2]);
  ram_map_pair #(.WORDS(64), .WIDTH(74), .TWO_PORT(1), .SEED(4)) u_tp_64x74 (clk, done[3], errors[3], reads[3]);
  ram_map_pair #(.WORDS(64), .WIDTH(33), .TWO_PORT(1), .SEED(5)) u_tp_64x33 (clk, done[4], errors[4], reads[4]);
  ram_map_pair #(.WORDS(256), .WIDTH(64), .TWO_PORT(1), .SEED(6)) u_tp_256x64 (clk, done[5], errors[5], reads[5]);
  ram_map_pair #(.WORDS(60), .WIDTH(35), .TWO_PORT(1), .SEED(7)) u_tp_60x35 (clk, done[6], errors[6], reads[6]);
  ram_map_pair #(.WORDS(64), .WIDTH(115), .TWO_PORT(1), .SEED(8)) u_tp_64x115 (clk, done[7], errors[7], reads[7]);
  ram_map_pair #(.WORDS(2000), .WIDTH(100), .TWO_PORT(0), .SEED(9)) u_sp_2000x100 (clk, done[8], errors[8], reads[8]);
  ram_map_pair #(.WORDS(2000), .WIDTH(40), .TWO_PORT(1), .SEED(10)) u_tp_2000x40 (clk, done[9], errors[9], reads[9]);
  ram_map_pair #(.WORDS(300), .WIDTH(64), .TWO_PORT(0), .SEED(11)) u_sp_300x64 (clk, done[10], errors[10], reads[10]);
  ram_map_pair #(.WORDS(300), .WIDTH(32), .TWO_PORT(1), .SEED(12)) u_tp_300x32 (clk, done[11], errors[11], reads[11]);
  ram_map_pair #(.WORDS(200), .WIDTH(20), .TWO_PORT(0), .SEED(13)) u_sp_200x20 (clk, done[12], errors[12], reads[12]);

  initial begin
    int total;
    total = 0;
    wait (&done);
    for (int k = 0; k < CONFIGS; k++) begin
      $display("config %0d: %0d reads compared, %0d mismatches", k, reads[k], errors[k]);
      total += errors[k];
      if (reads[k] < 500) begin
        $display("ERROR config %0d compared too few reads", k);
        total++;
      end
    end
    if (total == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", total);
    $finish;
  end
endmodule
