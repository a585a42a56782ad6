// Per-carrier sample history of both phases and the correlator window read.
module sd_det_hist
  import sd_pkg::*;
  import sd_det_pkg::*;
(
    input logic i_clk,
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_load,  // shift, per group
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_clear,  // cold opening
    input logic [GROUPS-1:0][LANE_CHANNELS-1:0][PHASES-1:0] i_select,  // row of a correlated item
    input logic [LANE_CHANNELS-1:0][PHASES-1:0] i_blank,  // cold opening, other phase
    input logic i_valid,
    input det_cplx_t i_sample,
    output det_cplx_t [DET_DEPTH-1:0] o_window,  // age 0 is the newest
    output det_cplx_t o_sample,
    output det_cplx_t [LENGTHS-1:0] o_leaving  // leaving the 32, 48, 64 sums
);

  // Packed, so synthesis keeps the correlator windows in flops rather than a memory.
  det_cplx_t [LANE_CHANNELS-1:0][PHASES-1:0][DET_DEPTH-1:0] history;
  det_cplx_t [DET_DEPTH-1:1] window;
  det_cplx_t [DET_DEPTH-1:1] window_r;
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

  // ROW READS
  // The power sums need the leaving samples of every accepted item. The item's
  // shift enable less its clear selects exactly its row, so they need no select
  // of their own.
  always_comb begin
    for (int k = 1; k < DET_DEPTH; k++) begin
      window[k] = row_read(k - 1, i_select[(k-1)/GROUP_LEN]);
    end
    for (int l = 0; l < LENGTHS; l++) begin
      int age;
      age = (l + 2) * SEG_LEN - 1;
      leaving[l] = row_read(age, i_load[age/GROUP_LEN] & ~i_clear[age/GROUP_LEN]);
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
  // The window and leaving samples load on every clock, because their row
  // selects are zero while no item arrives. The sample keeps its enable, as the
  // scale's item count and shift can still change after the carrier's last item.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      o_sample <= i_sample;
    end
    o_leaving <= leaving;
    window_r  <= window;
  end

  assign o_window = {window_r, o_sample};

endmodule
