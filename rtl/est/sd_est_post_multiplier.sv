// Signed multiplier shared by the post-processing steps, product two clocks after the operands.
module sd_est_post_multiplier
  import sd_est_post_pkg::*;
#(
    parameter int unsigned PORTS = 4
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic     [PORTS-1:0] i_valid,
    input  operand_t [PORTS-1:0] i_a,
    input  operand_t [PORTS-1:0] i_b,
    output product_t             o_product
);

  // PORT SELECT
  // The steps run one at a time, so at most one port is valid and the
  // operands are an AND-OR of the ports. An operand is held until a port
  // replaces it.
  operand_t a_nxt;
  operand_t b_nxt;
  operand_t a_r;
  operand_t b_r;

  always_comb begin
    a_nxt = '0;
    b_nxt = '0;
    for (int port = 0; port < PORTS; port++) begin
      a_nxt = a_nxt | (i_a[port] & {MUL_W{i_valid[port]}});
      b_nxt = b_nxt | (i_b[port] & {MUL_W{i_valid[port]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (|i_valid) begin
      a_r <= a_nxt;
      b_r <= b_nxt;
    end
  end

  // PRODUCT
  // Operands are sign-extended by hand to the product width, because the
  // simulator (Verilator 5.052 at -O2) mis-evaluates signed multiplies that
  // write a wider result.
  logic [PRODUCT_W-1:0] a_wide;
  logic [PRODUCT_W-1:0] b_wide;
  product_t product_r;

  assign a_wide = {{(PRODUCT_W - MUL_W) {a_r[MUL_W-1]}}, a_r};
  assign b_wide = {{(PRODUCT_W - MUL_W) {b_r[MUL_W-1]}}, b_r};

  always_ff @(posedge i_clk) begin
    product_r <= a_wide * b_wide;
  end

  assign o_product = product_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_valid))
  else $error("two post-processing steps on the shared multiplier");
`endif

endmodule
