// Burst header FIFO beside a pipeline, read at the slot its item carries.
module sd_hdr_fifo
  import sd_pkg::*;
#(
    parameter  type         HDR_T     = burst_hdr_t,
    parameter  int unsigned DEPTH     = 2,             // headers between push and pop
    parameter  int unsigned FIRST_GAP = 3,             // clocks between two pushes, at least
    localparam int unsigned PTR_W     = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  HDR_T             i_hdr,
    output logic [PTR_W-1:0] o_slot,      // slot of the next push
    input  logic             i_pop,
    input  logic [PTR_W-1:0] i_pop_slot,
    output HDR_T             o_hdr
);

  logic [PTR_W-1:0] wr_r;
  logic [PTR_W-1:0] rd_r;
  logic [PTR_W:0] count_r;
  HDR_T mem_r[DEPTH];
  HDR_T out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
      count_r <= '0;
    end else begin
      if (i_push) wr_r <= wr_r + 1'b1;
      if (i_pop) rd_r <= rd_r + 1'b1;
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) mem_r[wr_r] <= i_hdr;
    if (i_pop) out_r <= mem_r[i_pop_slot];
  end

  assign o_slot = wr_r;
  assign o_hdr  = out_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (DEPTH != 2 ** PTR_W) begin : g_depth_check
    $error("sd_hdr_fifo: DEPTH must be a power of two");
  end

  logic [FIRST_GAP-2:0] recent_push_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) recent_push_r <= '0;
    else recent_push_r <= {recent_push_r[FIRST_GAP-3:0], i_push};
  end

  a_first_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> recent_push_r == '0);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> count_r < (PTR_W + 1)'(DEPTH) || i_pop);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);

  a_pop_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> i_pop_slot == rd_r);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= (PTR_W + 1)'(DEPTH) && wr_r == rd_r + PTR_W'(count_r));
`endif

endmodule
