// Per-burst error gain, 1 / (2 pi amplitude) by one Newton step.
module sd_trk_gain
  import sd_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  logic [LANE_CH_W-1:0] i_channel,
    input  logic [         15:0] i_amplitude,
    input  logic [          3:0] i_kp_shift,
    input  logic [          3:0] i_ki_shift,
    output logic                 o_valid,
    output logic [LANE_CH_W-1:0] o_channel,
    output logic [         15:0] o_gain_even,
    output logic [         15:0] o_gain_odd,
    output logic [          4:0] o_shift_p,
    output logic [          4:0] o_shift_i
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned MANT_W = 16;  // unsigned 1.15
  localparam int unsigned RECIP_W = 17;  // unsigned 2.15
  localparam logic [MANT_W-1:0] SEED_OFFSET = 16'd46261;  // 24/17
  localparam logic [MANT_W-1:0] SEED_SLOPE = 16'd15420;  // 8/17
  localparam logic [MANT_W-1:0] SCALE_EVEN = 16'd41722;  // 2^18 / (2 pi)
  localparam logic [MANT_W-1:0] SCALE_ODD = 16'd29501;  // 2^18 / (2 pi sqrt 2)

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  logic [STAGES-1:0] valid_r;
  logic [LANE_CH_W-1:0] channel_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) channel_r[0] <= i_channel;
    for (int s = 1; s < STAGES; s++) begin
      if (valid_r[s-1]) channel_r[s] <= channel_r[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // NORMALIZE
  // ---------------------------------------------------------------------------
  // A zero amplitude is taken as one LSB to keep the gain finite.
  logic [15:0] amplitude;
  logic [3:0] msb;
  logic [MANT_W-1:0] mant_r;
  logic [3:0] msb_r;
  logic [3:0] kp_shift_r;
  logic [3:0] ki_shift_r;

  assign amplitude = (i_amplitude == '0) ? 16'd1 : i_amplitude;

  always_comb begin
    msb = '0;
    for (int b = 0; b < 16; b++) begin
      if (amplitude[b]) msb = 4'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      mant_r <= amplitude << (4'd15 - msb);
      msb_r <= msb;
      kp_shift_r <= i_kp_shift;
      ki_shift_r <= i_ki_shift;
    end
  end

  // ---------------------------------------------------------------------------
  // SEED
  // ---------------------------------------------------------------------------
  logic [2*MANT_W-1:0] seed_product;
  logic [MANT_W-1:0] seed_r;
  logic [MANT_W-1:0] mant_seed_r;
  logic [4:0] shift_p_r[4];
  logic [4:0] shift_i_r[4];

  assign seed_product = mant_r * SEED_SLOPE;

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      seed_r <= SEED_OFFSET - seed_product[MANT_W+14:15];
      mant_seed_r <= mant_r;
      shift_p_r[0] <= {1'b0, msb_r} + {1'b0, kp_shift_r};
      shift_i_r[0] <= {1'b0, msb_r} + {1'b0, ki_shift_r};
    end
  end

  // ---------------------------------------------------------------------------
  // NEWTON STEP
  // ---------------------------------------------------------------------------
  // y1 = 2 y0 - y0 (m y0)
  logic [2*MANT_W-1:0] check_product;
  logic [RECIP_W-1:0] check_r;
  logic [MANT_W-1:0] seed_d1_r;
  logic [MANT_W+RECIP_W-1:0] correction_product;
  logic [RECIP_W-1:0] correction_r;
  logic [MANT_W-1:0] seed_d2_r;
  logic [RECIP_W-1:0] recip_r;

  assign check_product = mant_seed_r * seed_r;
  assign correction_product = seed_d1_r * check_r;

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      check_r <= check_product[RECIP_W+14:15];
      seed_d1_r <= seed_r;
      shift_p_r[1] <= shift_p_r[0];
      shift_i_r[1] <= shift_i_r[0];
    end
    if (valid_r[2]) begin
      correction_r <= correction_product[RECIP_W+14:15];
      seed_d2_r <= seed_d1_r;
      shift_p_r[2] <= shift_p_r[1];
      shift_i_r[2] <= shift_i_r[1];
    end
    if (valid_r[3]) begin
      recip_r <= {seed_d2_r, 1'b0} - correction_r;
      shift_p_r[3] <= shift_p_r[2];
      shift_i_r[3] <= shift_i_r[2];
    end
  end

  // ---------------------------------------------------------------------------
  // SCALE
  // ---------------------------------------------------------------------------
  logic [RECIP_W+MANT_W-1:0] even_product;
  logic [RECIP_W+MANT_W-1:0] odd_product;

  assign even_product = recip_r * SCALE_EVEN;
  assign odd_product  = recip_r * SCALE_ODD;

  always_ff @(posedge i_clk) begin
    if (valid_r[4]) begin
      o_gain_even <= even_product[MANT_W+14:15];
      o_gain_odd  <= odd_product[MANT_W+14:15];
      o_shift_p   <= shift_p_r[3];
      o_shift_i   <= shift_i_r[3];
    end
  end

  logic unused;
  assign unused = ^{
    seed_product[2*MANT_W-1],
    seed_product[14:0],
    check_product[14:0],
    correction_product[MANT_W+RECIP_W-1],
    correction_product[14:0],
    even_product[RECIP_W+MANT_W-1-:2],
    even_product[14:0],
    odd_product[RECIP_W+MANT_W-1-:2],
    odd_product[14:0]
  };

  assign o_valid = valid_r[STAGES-1];
  assign o_channel = channel_r[STAGES-1];

endmodule
