// Registered copy of a control word, one instance per copy so that synthesis keeps the copies apart.
module sd_chan_copy #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_data <= '0;
    end else begin
      o_data <= i_data;
    end
  end

endmodule
