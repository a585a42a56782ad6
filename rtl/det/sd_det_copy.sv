// Register copy that synthesis keeps apart from its twins.
module sd_det_copy #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  // Copies of one select or enable share their input, so they would be merged
  // into one flop with the combined fanout. Each copy is its own instance, and
  // the flow keeps the hierarchy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_q <= '0;
    end else begin
      o_q <= i_d;
    end
  end

endmodule
