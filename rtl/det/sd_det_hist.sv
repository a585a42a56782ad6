// Per-carrier sample history of both phases and the correlator window read.
module sd_det_hist
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input logic i_clk,
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_load,  // shift, per group
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_clear,  // cold opening
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_select,  // row read, zero when cold
    input logic [LANE_CHANNELS-1:0][PHASES-1:0] i_blank,  // cold opening, other phase
    input logic [GROUPS-1:0] i_capture,  // item is correlated
    input logic i_valid,
    input det_cplx_t i_sample,
    output det_cplx_t [DET_DEPTH-1:0] o_window,  // age 0 is the newest
    output det_cplx_t o_sample,
    output det_cplx_t [LENGTHS-1:0] o_leaving  // leaving the 32, 48, 64 sums
);

  // Packed, so synthesis keeps the correlator windows in flops rather than a memory.
  det_cplx_t [LANE_CHANNELS-1:0][PHASES-1:0][DET_DEPTH-1:0] history;
  det_cplx_t [DET_DEPTH-1:0] window;
  det_cplx_t [LENGTHS-1:0] leaving;

  // Row of the item's carrier and phase, by one-hot AND-OR
  function automatic det_cplx_t row_read(input int age,
                                         input logic [LANE_CHANNELS-1:0][PHASES-1:0] select);
    det_cplx_t value;
    value = '0;
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      for (int p = 0; p < PHASES; p++) begin
        value = value | (select[c][p] ? history[c][p][age] : '0);
      end
    end
    return value;
  endfunction

  // WINDOW READ
  always_comb begin
    window[0] = i_sample;
    for (int k = 1; k < DET_DEPTH; k++) begin
      window[k] = row_read(k - 1, i_select[(k-1)/GROUP_LEN]);
    end
    for (int l = 0; l < LENGTHS; l++) begin
      leaving[l] = row_read((l + 2) * SEG_LEN - 1, i_select[((l+2)*SEG_LEN-1)/GROUP_LEN]);
    end
  end

  // HISTORY
  // A cold opening clears both phases, and its own sample enters its phase.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < LANE_CHANNELS; c++) begin
      for (int p = 0; p < PHASES; p++) begin
        if (i_load[0][c][p]) begin
          history[c][p][0] <= i_blank[c][p] ? '0 : i_sample;
        end
        for (int k = 1; k < DET_DEPTH; k++) begin
          if (i_load[k/GROUP_LEN][c][p]) begin
            history[c][p][k] <= i_clear[k/GROUP_LEN][c][p] ? '0 : history[c][p][k-1];
          end
        end
      end
    end
  end

  // STAGE 2
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_sample  <= i_sample;
      o_leaving <= leaving;
    end
    for (int k = 0; k < DET_DEPTH; k++) begin
      if (i_capture[k/GROUP_LEN]) begin
        o_window[k] <= window[k];
      end
    end
  end

endmodule
