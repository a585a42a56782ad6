// Time base plus an offset, added as two halves in consecutive clocks.
module sd_btp_time_add
  import sd_pkg::*;
#(
    parameter  int unsigned OFFSET_W = 33,
    localparam int unsigned HALF_W   = TIME_W / 2
) (
    input  logic                 i_clk,
    input  logic  [  HALF_W-1:0] i_time_high,  // upper half of the time base
    input  logic  [  HALF_W-1:0] i_load_low,   // lower half the time base loads in this clock
    input  logic  [OFFSET_W-1:0] i_offset,
    output time_t                o_sum         // time base plus the offset of the previous clock
);

  logic [HALF_W:0] low_r;  // carry on top
  logic [OFFSET_W-1:HALF_W] offset_high_r;

  always_ff @(posedge i_clk) begin
    low_r <= {1'b0, i_load_low} + {1'b0, i_offset[HALF_W-1:0]};
    offset_high_r <= i_offset[OFFSET_W-1:HALF_W];
  end

  assign o_sum = {i_time_high + HALF_W'(offset_high_r) + HALF_W'(low_r[HALF_W]), low_r[HALF_W-1:0]};

endmodule
