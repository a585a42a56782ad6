// Base-2 logarithm of an unsigned value, 6.8 fixed point, two clocks.
module sd_est_log2 #(
    parameter int unsigned IN_W = 48
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_valid,
    input  logic [IN_W-1:0] i_value,  // 0 reads as 1
    output logic            o_valid,
    output logic [    13:0] o_log
);

  import sd_est_lut::*;

  logic [1:0] valid_r;
  logic [IN_W-1:0] value_r;
  logic [5:0] msb_r;
  logic [13:0] log_r;

  function automatic logic [5:0] msb_of(input logic [IN_W-1:0] value);
    logic [5:0] position;
    position = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (value[i]) position = 6'(i);
    end
    return position;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[0], i_valid};
    end
  end

  // LEADING ONE
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      value_r <= i_value;
      msb_r   <= msb_of(i_value);
    end
  end

  // MANTISSA LOOKUP
  logic [IN_W-1:0] normalized;
  logic [5:0] mantissa;
  assign normalized = value_r << (IN_W - 1 - int'(msb_r));
  assign mantissa   = normalized[IN_W-2-:6];

  logic unused_bits;
  assign unused_bits = ^{normalized[IN_W-1], normalized[IN_W-8:0]};

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      if (value_r <= IN_W'(1)) begin
        log_r <= '0;
      end else begin
        log_r <= {msb_r, log2_frac(mantissa)};
      end
    end
  end

  assign o_valid = valid_r[1];
  assign o_log   = log_r;

endmodule
