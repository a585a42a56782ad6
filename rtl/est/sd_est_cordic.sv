// Pipelined CORDIC for vectoring and rotation, angles in cycles.
module sd_est_cordic #(
    parameter int unsigned DATA_W  = 20,
    parameter int unsigned ANGLE_W = 18,
    parameter int unsigned STAGES  = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic                      i_vector,  // 1: vectoring, 0: rotation
    input  logic signed [ DATA_W-1:0] i_x,
    input  logic signed [ DATA_W-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_angle,
    output logic                      o_valid,
    output logic signed [ DATA_W-1:0] o_x,
    output logic signed [ DATA_W-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_angle
);

  localparam logic signed [ANGLE_W-1:0] HALF = ANGLE_W'(1) <<< (ANGLE_W - 1);
  localparam logic signed [ANGLE_W-1:0] QUARTER = ANGLE_W'(1) <<< (ANGLE_W - 2);

  // arctan(2^-i) in cycles, 0.18
  function automatic logic signed [ANGLE_W-1:0] atan_of(input int unsigned i);
    logic [17:0] value;
    case (i)
      0: value = 18'd32768;
      1: value = 18'd19344;
      2: value = 18'd10221;
      3: value = 18'd5188;
      4: value = 18'd2604;
      5: value = 18'd1303;
      6: value = 18'd652;
      7: value = 18'd326;
      8: value = 18'd163;
      9: value = 18'd81;
      10: value = 18'd41;
      11: value = 18'd20;
      12: value = 18'd10;
      13: value = 18'd5;
      14: value = 18'd3;
      15: value = 18'd1;
      default: value = 18'd0;
    endcase
    return ANGLE_W'(signed'({1'b0, value}) >>> (18 - ANGLE_W));
  endfunction

  logic [STAGES:0] valid_r;
  logic [STAGES-1:0] vector_r;
  logic signed [DATA_W-1:0] x_r[STAGES+1];
  logic signed [DATA_W-1:0] y_r[STAGES+1];
  logic signed [ANGLE_W-1:0] z_r[STAGES+1];

  // CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], i_valid};
    end
  end

  // QUADRANT
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      vector_r[0] <= i_vector;
      if (i_vector) begin
        if (i_x < 0) begin
          x_r[0] <= -i_x;
          y_r[0] <= -i_y;
          z_r[0] <= HALF;
        end else begin
          x_r[0] <= i_x;
          y_r[0] <= i_y;
          z_r[0] <= '0;
        end
      end else begin
        if (i_angle > QUARTER || i_angle < -QUARTER) begin
          x_r[0] <= -i_x;
          y_r[0] <= -i_y;
          z_r[0] <= i_angle - HALF;
        end else begin
          x_r[0] <= i_x;
          y_r[0] <= i_y;
          z_r[0] <= i_angle;
        end
      end
    end
  end

  // MICRO-ROTATIONS
  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    logic up;
    assign up = vector_r[i] ? (y_r[i] < 0) : (z_r[i] >= 0);

    always_ff @(posedge i_clk) begin
      if (valid_r[i]) begin
        if (i + 1 < STAGES) vector_r[i+1] <= vector_r[i];
        if (up) begin
          x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
          y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
          z_r[i+1] <= z_r[i] - atan_of(i);
        end else begin
          x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
          y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
          z_r[i+1] <= z_r[i] + atan_of(i);
        end
      end
    end
  end

  assign o_valid = valid_r[STAGES];
  assign o_x = x_r[STAGES];
  assign o_y = y_r[STAGES];
  assign o_angle = z_r[STAGES];

endmodule
