// Tuner NCO and complex mixer with per-carrier phase state.
module sd_tune_mix
  import sd_pkg::*;
  import sd_tune_pkg::*;
  import sd_tune_coef_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic        [BLOCK_W-1:0] i_phase,
    input  nco_block_t                i_block,
    input  logic                      i_block_init,
    input  logic                      i_sample_valid,
    input  logic        [BLOCK_W-1:0] i_sample_index,
    input  logic                      i_sample_flag,
    input  cplx_t                     i_sample_data,
    output sample_tag_t               o_tag,
    output hb_entry_t                 o_entry
);

  localparam int unsigned PROD_W = SAMPLE_W + HB_W;
  localparam int unsigned TAYLOR_W = SIN_W + 1 + 18;
  localparam int unsigned MIX_SHIFT = 15;  // 2^-16 LSB products to 2^-1 LSB
  localparam int unsigned HALVES_W = HB_W + 1;

  typedef logic [NCO_W-1:0] phase_t;
  typedef logic signed [HB_W-1:0] trig_t;  // signed 1.16

  // ---------------------------------------------------------------------------
  // PHASE STATE
  // ---------------------------------------------------------------------------
  nco_block_t nco_block_r;
  phase_t acc_r;
  logic acc_owner_valid_r;
  logic [LANE_CH_W-1:0] acc_owner_r;
  logic cont_new;
  logic start;
  logic step_valid;
  logic step_first;
  logic signed [NCO_W-1:0] step_freq;
  phase_t phase_ram_rdata;
  phase_t phase_use;

  // The accumulator still holds this carrier's phase when the last block run
  // through the NCO was the same carrier, so the RAM copy is not read.
  assign cont_new = acc_owner_valid_r && (acc_owner_r == i_block.channel) && !i_block_init;
  assign start = i_phase == BLOCK_W'(T_NCO_START);
  assign step_first = start;
  assign step_valid = start ? i_block.valid : nco_block_r.valid;
  assign step_freq = start ? i_block.freq : nco_block_r.freq;

  always_comb begin
    if (!step_first) phase_use = acc_r;
    else if (i_block_init) phase_use = '0;
    else if (cont_new) phase_use = acc_r;
    else phase_use = phase_ram_rdata;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nco_block_r.valid <= 1'b0;
      acc_owner_valid_r <= 1'b0;
    end else if (start) begin
      nco_block_r.valid <= i_block.valid;
      if (i_block.valid) begin
        acc_owner_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start && i_block.valid) begin
      nco_block_r.channel <= i_block.channel;
      nco_block_r.decim <= i_block.decim;
      nco_block_r.freq <= i_block.freq;
      nco_block_r.seq <= i_block.seq;
      acc_owner_r <= i_block.channel;
    end
    if (step_valid) begin
      acc_r <= phase_use + phase_t'(step_freq);
    end
  end

  // Phase RAM: read two clocks before the start, store the final phase in the
  // start clock of the following slot.
  logic phase_read;
  logic phase_store;

  assign phase_read = (i_phase == BLOCK_W'(T_NCO_READ)) && i_block.valid && !i_block_init
      && !cont_new;
  assign phase_store = start && nco_block_r.valid;

  sd_ram_tp #(
      .WORDS(LANE_CHANNELS),
      .WIDTH(NCO_W)
  ) u_phase_ram (
      .i_clk  (i_clk),
      .i_wen  (phase_store),
      .i_waddr(nco_block_r.channel),
      .i_wdata(acc_r),
      .i_wmask({NCO_W{1'b1}}),
      .i_ren  (phase_read),
      .i_raddr(i_block.channel),
      .o_rdata(phase_ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // SIN AND COS
  // ---------------------------------------------------------------------------
  sample_tag_t tag_a_r;
  sample_tag_t tag_b_r;
  sample_tag_t tag_c_r;
  sample_tag_t tag_d_r;
  sample_tag_t tag_e_r;
  sample_tag_t tag_f_r;
  sample_tag_t step_tag;

  always_comb begin
    step_tag.valid = step_valid;
    step_tag.channel = start ? i_block.channel : nco_block_r.channel;
    step_tag.decim = start ? i_block.decim : nco_block_r.decim;
    step_tag.index = i_phase - BLOCK_W'(T_NCO_START);
    step_tag.seq = start ? i_block.seq : nco_block_r.seq;
  end

  // Table lookup at the bin centre and the offset from it in radians
  logic [1:0] quad_a_r;
  logic [SIN_W-1:0] sin_a_r;
  logic [SIN_W-1:0] cos_a_r;
  logic signed [17:0] delta_a_r;  // 2^-24 rad
  logic [SIN_INDEX_W-1:0] lookup_index;
  logic signed [11:0] offset_cycles;  // 2^-21 cycles from the bin centre
  logic signed [17:0] offset_rad;  // 2^-24 rad

  assign lookup_index = phase_use[NCO_W-3-:SIN_INDEX_W];
  assign offset_cycles = {~phase_use[22], phase_use[21:11]};
  assign offset_rad = 18'(({{(25 - 12) {offset_cycles[11]}}, offset_cycles}
      * {{(25 - TWO_PI_W) {1'b0}}, TWO_PI}) >> 7);

  always_ff @(posedge i_clk) begin
    if (step_valid) begin
      quad_a_r  <= phase_use[NCO_W-1-:2];
      sin_a_r   <= SIN_TABLE[lookup_index];
      cos_a_r   <= SIN_TABLE[~lookup_index];
      delta_a_r <= offset_rad;
    end
  end

  // Taylor products
  logic [1:0] quad_b_r;
  logic [SIN_W-1:0] sin_b_r;
  logic [SIN_W-1:0] cos_b_r;
  logic signed [TAYLOR_W-1:0] dsin_b_r;  // delta * cos
  logic signed [TAYLOR_W-1:0] dcos_b_r;  // delta * sin

  logic [TAYLOR_W-1:0] sin_a_wide;
  logic [TAYLOR_W-1:0] cos_a_wide;
  logic [TAYLOR_W-1:0] delta_a_wide;

  assign sin_a_wide   = {{(TAYLOR_W - SIN_W) {1'b0}}, sin_a_r};
  assign cos_a_wide   = {{(TAYLOR_W - SIN_W) {1'b0}}, cos_a_r};
  assign delta_a_wide = {{(TAYLOR_W - 18) {delta_a_r[17]}}, delta_a_r};

  always_ff @(posedge i_clk) begin
    if (tag_a_r.valid) begin
      quad_b_r <= quad_a_r;
      sin_b_r  <= sin_a_r;
      cos_b_r  <= cos_a_r;
      dsin_b_r <= cos_a_wide * delta_a_wide;
      dcos_b_r <= sin_a_wide * delta_a_wide;
    end
  end

  // First quadrant values, rounded to 1.16
  logic [1:0] quad_c_r;
  trig_t sin_c_r;
  trig_t cos_c_r;
  trig_t sin_sum;
  trig_t cos_sum;

  // Sum in 2^-18 units, rounded to 2^-16 by the constant 2; the shift keeps
  // the low bits of the sum, so its sign is not needed
  logic [SIN_W+2:0] dsin_scaled;
  logic [SIN_W+2:0] dcos_scaled;

  assign dsin_scaled = {
    {(SIN_W + 3 - (TAYLOR_W - 23)) {dsin_b_r[TAYLOR_W-1]}}, dsin_b_r[TAYLOR_W-1:23]
  };
  assign dcos_scaled = {
    {(SIN_W + 3 - (TAYLOR_W - 23)) {dcos_b_r[TAYLOR_W-1]}}, dcos_b_r[TAYLOR_W-1:23]
  };
  assign sin_sum = HB_W'(({2'b0, sin_b_r, 1'b0} + dsin_scaled + (SIN_W + 3)'(2)) >> 2);
  assign cos_sum = HB_W'(({2'b0, cos_b_r, 1'b0} - dcos_scaled + (SIN_W + 3)'(2)) >> 2);

  always_ff @(posedge i_clk) begin
    if (tag_b_r.valid) begin
      quad_c_r <= quad_b_r;
      sin_c_r  <= sin_sum;
      cos_c_r  <= cos_sum;
    end
  end

  // Quadrant
  trig_t sin_d_r;
  trig_t cos_d_r;

  always_ff @(posedge i_clk) begin
    if (tag_c_r.valid) begin
      case (quad_c_r)
        2'd0: begin
          cos_d_r <= cos_c_r;
          sin_d_r <= sin_c_r;
        end
        2'd1: begin
          cos_d_r <= -sin_c_r;
          sin_d_r <= cos_c_r;
        end
        2'd2: begin
          cos_d_r <= -cos_c_r;
          sin_d_r <= -sin_c_r;
        end
        default: begin
          cos_d_r <= sin_c_r;
          sin_d_r <= -cos_c_r;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // MIXER
  // ---------------------------------------------------------------------------
  // x * exp(-j theta): re = xr cos + xi sin, im = xi cos - xr sin. Products
  // are formed on operands sign-extended by hand, because Verilator 5.052
  // zero-extends signed operands of some wider products.
  logic signed [PROD_W-1:0] rc_e_r;
  logic signed [PROD_W-1:0] is_e_r;
  logic signed [PROD_W-1:0] ic_e_r;
  logic signed [PROD_W-1:0] rs_e_r;
  logic flag_e_r;
  logic [PROD_W-1:0] sample_re_wide;
  logic [PROD_W-1:0] sample_im_wide;
  logic [PROD_W-1:0] cos_wide;
  logic [PROD_W-1:0] sin_wide;

  assign sample_re_wide = {{(PROD_W - SAMPLE_W) {i_sample_data.re[SAMPLE_W-1]}}, i_sample_data.re};
  assign sample_im_wide = {{(PROD_W - SAMPLE_W) {i_sample_data.im[SAMPLE_W-1]}}, i_sample_data.im};
  assign cos_wide = {{(PROD_W - HB_W) {cos_d_r[HB_W-1]}}, cos_d_r};
  assign sin_wide = {{(PROD_W - HB_W) {sin_d_r[HB_W-1]}}, sin_d_r};

  always_ff @(posedge i_clk) begin
    if (tag_d_r.valid) begin
      rc_e_r   <= sample_re_wide * cos_wide;
      is_e_r   <= sample_im_wide * sin_wide;
      ic_e_r   <= sample_im_wide * cos_wide;
      rs_e_r   <= sample_re_wide * sin_wide;
      flag_e_r <= i_sample_flag;
    end
  end

  hb_t mix_re;
  hb_t mix_im;
  hb_entry_t entry_f_r;

  // Round half up as one add and a narrow increment: adding 1 to the sum
  // in units of half an output LSB and dropping that bit is the same.
  logic [HALVES_W-1:0] sum_re;  // half output LSBs
  logic [HALVES_W-1:0] sum_im;

  assign sum_re = HALVES_W'(({rc_e_r[PROD_W-1], rc_e_r} + {is_e_r[PROD_W-1], is_e_r}) >> (MIX_SHIFT - 1));
  assign sum_im = HALVES_W'(({ic_e_r[PROD_W-1], ic_e_r} - {rs_e_r[PROD_W-1], rs_e_r}) >> (MIX_SHIFT - 1));
  assign mix_re = HB_W'((sum_re + HALVES_W'(1)) >> 1);
  assign mix_im = HB_W'((sum_im + HALVES_W'(1)) >> 1);

  always_ff @(posedge i_clk) begin
    if (tag_e_r.valid) begin
      entry_f_r.re   <= mix_re;
      entry_f_r.im   <= mix_im;
      entry_f_r.flag <= flag_e_r;
    end
  end

  // ---------------------------------------------------------------------------
  // TAG PIPELINE
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_a_r.valid <= 1'b0;
      tag_b_r.valid <= 1'b0;
      tag_c_r.valid <= 1'b0;
      tag_d_r.valid <= 1'b0;
      tag_e_r.valid <= 1'b0;
      tag_f_r.valid <= 1'b0;
    end else begin
      tag_a_r.valid <= step_tag.valid;
      tag_b_r.valid <= tag_a_r.valid;
      tag_c_r.valid <= tag_b_r.valid;
      tag_d_r.valid <= tag_c_r.valid;
      tag_e_r.valid <= tag_d_r.valid;
      tag_f_r.valid <= tag_e_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_tag.valid) tag_a_r[$bits(sample_tag_t)-2:0] <= step_tag[$bits(sample_tag_t)-2:0];
    if (tag_a_r.valid) tag_b_r[$bits(sample_tag_t)-2:0] <= tag_a_r[$bits(sample_tag_t)-2:0];
    if (tag_b_r.valid) tag_c_r[$bits(sample_tag_t)-2:0] <= tag_b_r[$bits(sample_tag_t)-2:0];
    if (tag_c_r.valid) tag_d_r[$bits(sample_tag_t)-2:0] <= tag_c_r[$bits(sample_tag_t)-2:0];
    if (tag_d_r.valid) tag_e_r[$bits(sample_tag_t)-2:0] <= tag_d_r[$bits(sample_tag_t)-2:0];
    if (tag_e_r.valid) tag_f_r[$bits(sample_tag_t)-2:0] <= tag_e_r[$bits(sample_tag_t)-2:0];
  end

  assign o_tag   = tag_f_r;
  assign o_entry = entry_f_r;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The collected sample meets its sin and cos in the mixer
  a_sample_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_d_r.valid == i_sample_valid);

  a_sample_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_d_r.valid |-> tag_d_r.index == i_sample_index);
`endif

endmodule
