// Cosine and sine of a phase index from the quarter-wave table.
module sd_trk_sincos
  import sd_trk_sine_pkg::*;
(
    input  logic        [PHASE_BITS-1:0] i_phase,
    output logic signed [    SINE_W-1:0] o_cos,
    output logic signed [    SINE_W-1:0] o_sin
);

  localparam int unsigned STEP_W = PHASE_BITS - 2;

  logic [1:0] quadrant;
  logic [STEP_W-1:0] step;
  logic [STEP_W:0] mirror;
  logic signed [SINE_W-1:0] near;  // sin of the step
  logic signed [SINE_W-1:0] far;  // cos of the step

  assign quadrant = i_phase[PHASE_BITS-1-:2];
  assign step = i_phase[STEP_W-1:0];
  assign mirror = (STEP_W + 1)'(QUARTER) - {1'b0, step};
  assign near = SINE[{1'b0, step}];
  assign far = SINE[mirror];

  always_comb begin
    case (quadrant)
      2'd0: begin
        o_cos = far;
        o_sin = near;
      end
      2'd1: begin
        o_cos = -near;
        o_sin = far;
      end
      2'd2: begin
        o_cos = -far;
        o_sin = -near;
      end
      default: begin
        o_cos = near;
        o_sin = -far;
      end
    endcase
  end

endmodule
