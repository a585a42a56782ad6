// Cubic interpolator of the payload readout, built without the slope output.
module sd_est_interp
  import sd_pkg::*;
  import sd_est_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic              i_bypass,  // pass x1 straight
    input  logic              i_seam,    // seam set, the point lies between x0 and x1
    input  cplx_t [      3:0] i_x,       // x0 .. x3, the point lies between x1 and x2
    input  logic  [ MU_W-1:0] i_mu,
    input  logic  [TAG_W-1:0] i_tag,
    output logic              o_valid,
    output cplx_t             o_y,
    output logic  [TAG_W-1:0] o_tag
);

  cplx_t unused_slope;

  sd_est_cubic #(
      .TAG_W(TAG_W),
      .SLOPE(1'b0)
  ) u_cubic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (i_valid),
      .i_bypass(i_bypass),
      .i_seam  (i_seam),
      .i_x     (i_x),
      .i_mu    (i_mu),
      .i_tag   (i_tag),
      .o_valid (o_valid),
      .o_y     (o_y),
      .o_slope (unused_slope),
      .o_tag   (o_tag)
  );

endmodule
