// Sample history and segmented non-coherent correlator over its window.
module sd_det_corr
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input logic i_clk,
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_s1_load,
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_s1_clear,
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_s1_select,
    input logic [LANE_CHANNELS-1:0][PHASES-1:0] i_s1_blank,
    input logic i_s1_valid,
    input det_cplx_t i_s1_sample,
    input logic [6:2][ENABLE_COPIES-1:0] i_enable,  // compute item in stage k
    input uw_entry_t [UW_ENTRIES-1:0] i_uw_table,
    input logic [UW_IDX_W-1:0] i_s2_uw_index,
    input uw_len_t i_s2_length,
    input uw_len_t i_s3_length,
    output det_cplx_t o_s2_sample,
    output det_cplx_t [LENGTHS-1:0] o_s2_leaving,
    output logic signed [MAX_SEGS-1:0][SEG_W-1:0] o_s4_seg_re,  // S_j, first UW segment at 0
    output logic signed [MAX_SEGS-1:0][SEG_W-1:0] o_s4_seg_im,
    output logic [METRIC_W-1:0] o_s7_metric
);

  localparam int unsigned OCTETS = DET_DEPTH / 8;

  det_cplx_t [DET_DEPTH-1:0] window_s2;
  logic [2*UW_MAX_LEN-1:0] uw_symbols_s2;
  logic signed [TERM_W-1:0] term_re[DET_DEPTH];
  logic signed [TERM_W-1:0] term_im[DET_DEPTH];
  logic signed [OCTET_W-1:0] octet_re_s3[OCTETS];
  logic signed [OCTET_W-1:0] octet_im_s3[OCTETS];
  logic signed [SEG_W-1:0] age_re[MAX_SEGS];
  logic signed [SEG_W-1:0] age_im[MAX_SEGS];
  uw_len_t held_s3;
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_re;  // UW order
  logic signed [MAX_SEGS-1:0][SEG_W-1:0] seg_im;
  logic [SEG_SQUARE_W-1:0] square_re_s5[MAX_SEGS];
  logic [SEG_SQUARE_W-1:0] square_im_s5[MAX_SEGS];
  logic [SEG_MAG_W-1:0] mag_s6[MAX_SEGS];

  function automatic logic [SEG_SQUARE_W-1:0] square(input logic signed [SEG_W-1:0] value);
    logic signed [SEG_SQUARE_W:0] wide;
    wide = (SEG_SQUARE_W + 1)'(value);
    return SEG_SQUARE_W'(wide * wide);
  endfunction

  // HISTORY
  sd_det_hist u_hist (
      .i_clk    (i_clk),
      .i_load   (i_s1_load),
      .i_clear  (i_s1_clear),
      .i_select (i_s1_select),
      .i_blank  (i_s1_blank),
      .i_valid  (i_s1_valid),
      .i_sample (i_s1_sample),
      .o_window (window_s2),
      .o_sample (o_s2_sample),
      .o_leaving(o_s2_leaving)
  );

  assign uw_symbols_s2 = i_uw_table[i_s2_uw_index].symbols;

  // TERMS
  // The sample of age a meets UW symbol L-1-a, and ages from L on carry no weight.
  for (genvar a = 0; a < DET_DEPTH; a++) begin : g_term
    localparam int unsigned IDX32 = (a < 32) ? 31 - a : 0;
    localparam int unsigned IDX48 = (a < 48) ? 47 - a : 0;
    localparam int unsigned IDX64 = UW_MAX_LEN - 1 - a;

    logic [1:0] point;
    logic weight;
    logic signed [TERM_W-1:0] x;
    logic signed [TERM_W-1:0] y;
    logic signed [TERM_W-1:0] ux;  // Re(u) * x
    logic signed [TERM_W-1:0] uy;
    logic signed [TERM_W-1:0] vx;  // Im(u) * x
    logic signed [TERM_W-1:0] vy;

    always_comb begin
      case (i_s2_length)
        UW_LEN_32: begin
          point  = uw_symbols_s2[2*IDX32+:2];
          weight = (a < 32);
        end
        UW_LEN_48: begin
          point  = uw_symbols_s2[2*IDX48+:2];
          weight = (a < 48);
        end
        default: begin
          point  = uw_symbols_s2[2*IDX64+:2];
          weight = 1'b1;
        end
      endcase
      x = TERM_W'(window_s2[a].re);
      y = TERM_W'(window_s2[a].im);
      ux = point[0] ? -x : x;
      uy = point[0] ? -y : y;
      vx = point[1] ? -x : x;
      vy = point[1] ? -y : y;
      term_re[a] = weight ? ux + vy : '0;
      term_im[a] = weight ? uy - vx : '0;
    end
  end

  // OCTETS
  // The terms are short, so the eight-term sums fit one stage.
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < OCTETS; m++) begin
      if (i_enable[2][m*ENABLE_COPIES/OCTETS]) begin
        logic signed [PAIR_W-1:0] pair_re[4];
        logic signed [PAIR_W-1:0] pair_im[4];
        for (int q = 0; q < 4; q++) begin
          pair_re[q] = PAIR_W'(term_re[8*m+2*q]) + PAIR_W'(term_re[8*m+2*q+1]);
          pair_im[q] = PAIR_W'(term_im[8*m+2*q]) + PAIR_W'(term_im[8*m+2*q+1]);
        end
        octet_re_s3[m] <= (OCTET_W'(pair_re[0]) + OCTET_W'(pair_re[1])) +
            (OCTET_W'(pair_re[2]) + OCTET_W'(pair_re[3]));
        octet_im_s3[m] <= (OCTET_W'(pair_im[0]) + OCTET_W'(pair_im[1])) +
            (OCTET_W'(pair_im[2]) + OCTET_W'(pair_im[3]));
      end
    end
  end

  // SEGMENTS
  // Age segment g holds UW segment (segments - 1 - g). Segments past the
  // history are zero, so a longer word keeps only its newest symbols.
  for (genvar g = 0; g < MAX_SEGS; g++) begin : g_age
    if (g < DET_SEGMENTS) begin : g_sum
      assign age_re[g] = SEG_W'(octet_re_s3[2*g]) + SEG_W'(octet_re_s3[2*g+1]);
      assign age_im[g] = SEG_W'(octet_im_s3[2*g]) + SEG_W'(octet_im_s3[2*g+1]);
    end else begin : g_zero
      assign age_re[g] = '0;
      assign age_im[g] = '0;
    end
  end

  assign held_s3 = held_length(i_s3_length);

  always_comb begin
    seg_re = '0;
    seg_im = '0;
    case (held_s3)
      UW_LEN_32: begin
        seg_re[0] = age_re[1];
        seg_im[0] = age_im[1];
        seg_re[1] = age_re[0];
        seg_im[1] = age_im[0];
      end
      UW_LEN_48: begin
        seg_re[0] = age_re[2];
        seg_im[0] = age_im[2];
        seg_re[1] = age_re[1];
        seg_im[1] = age_im[1];
        seg_re[2] = age_re[0];
        seg_im[2] = age_im[0];
      end
      default: begin
        for (int j = 0; j < MAX_SEGS; j++) begin
          seg_re[j] = age_re[MAX_SEGS-1-j];
          seg_im[j] = age_im[MAX_SEGS-1-j];
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MAX_SEGS; j++) begin
      if (i_enable[3][j%ENABLE_COPIES]) begin
        o_s4_seg_re[j] <= seg_re[j];
        o_s4_seg_im[j] <= seg_im[j];
      end
    end
  end

  // SQUARES
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MAX_SEGS; j++) begin
      if (i_enable[4][j%ENABLE_COPIES]) begin
        square_re_s5[j] <= square(o_s4_seg_re[j]);
        square_im_s5[j] <= square(o_s4_seg_im[j]);
      end
    end
  end

  // METRIC
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MAX_SEGS; j++) begin
      if (i_enable[5][j%ENABLE_COPIES]) begin
        mag_s6[j] <= SEG_MAG_W'(square_re_s5[j]) + SEG_MAG_W'(square_im_s5[j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable[6][0]) begin
      o_s7_metric <= (METRIC_W'(mag_s6[0]) + METRIC_W'(mag_s6[1])) +
          (METRIC_W'(mag_s6[2]) + METRIC_W'(mag_s6[3]));
    end
  end

endmodule
