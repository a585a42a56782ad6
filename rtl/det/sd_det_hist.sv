// Per-carrier sample history of both phases and the correlator window read.
module sd_det_hist
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_load,     // accepted item
    input  logic                   i_cold,     // cold opening on this item
    input  logic                   i_capture,  // item is correlated
    input  logic  [ LANE_CH_W-1:0] i_channel,
    input  logic                   i_mid,
    input  cplx_t                  i_data,
    output cplx_t [UW_MAX_LEN-1:0] o_window,   // age 0 is the newest sample
    output cplx_t                  o_sample,
    output cplx_t [   LENGTHS-1:0] o_leaving   // samples leaving the 32, 48, 64 sums
);

  // The 64-sample power sum also needs the sample that leaves the window.
  localparam int unsigned DEPTH = UW_MAX_LEN;

  // Packed, so synthesis keeps the correlator windows in flops rather than a memory.
  cplx_t [LANE_CHANNELS-1:0][PHASES-1:0][DEPTH-1:0] history;
  cplx_t [UW_MAX_LEN-1:0] window;
  cplx_t [LENGTHS-1:0] leaving;

  // WINDOW READ
  // A cold opening clears both phases, so the window behind its own sample is zero.
  always_comb begin
    window[0] = i_data;
    for (int k = 1; k < UW_MAX_LEN; k++) begin
      window[k] = i_cold ? '0 : history[i_channel][i_mid][k-1];
    end
    leaving[0] = i_cold ? '0 : history[i_channel][i_mid][31];
    leaving[1] = i_cold ? '0 : history[i_channel][i_mid][47];
    leaving[2] = i_cold ? '0 : history[i_channel][i_mid][63];
  end

  // HISTORY
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      for (int p = 0; p < PHASES; p++) begin
        if (i_load && i_channel == LANE_CH_W'(c) && (i_cold || i_mid == p[0])) begin
          history[c][p][0] <= (i_mid == p[0]) ? i_data : '0;
          for (int k = 1; k < DEPTH; k++) begin
            history[c][p][k] <= i_cold ? '0 : history[c][p][k-1];
          end
        end
      end
    end
  end

  // STAGE 1
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      o_sample  <= i_data;
      o_leaving <= leaving;
    end
    if (i_capture) begin
      o_window <= window;
    end
  end

endmodule
