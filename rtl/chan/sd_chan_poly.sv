// Channelizer input side: branch delay chains, tap selection and frame tags.
module sd_chan_poly
  import sd_pkg::*;
  import sd_chan_coeffs_pkg::*;
  import sd_chan_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  cplx_t                  i_data,
    output logic                   o_valid,
    output tag_t                   o_tag,
    output cplx_t [CHAIN_TAPS-1:0] o_data,
    output coef_t [CHAIN_TAPS-1:0] o_coef
);

  localparam int unsigned FRAMES_W = $clog2(FILL_FRAMES + 1);
  localparam int unsigned GROUP_TAPS = 4;  // chain taps per load enable copy
  localparam int unsigned GROUPS = (CHAIN_TAPS + GROUP_TAPS - 1) / GROUP_TAPS;

  if (PROTOTYPE_TAPS > TAPS) begin : g_size_check
    $error("sd_chan_poly: more taps than the generated prototype");
  end

  // FRAME COUNTERS
  logic [PHASE_W-1:0] phase_r;
  logic [FRAMES_W-1:0] frames_r;
  logic odd_r;

  // INPUT REGISTER
  // The input register and everything after it up to the FFT commutators
  // load every clock. Each is read only in the clock its valid marks, and the
  // registers that hold across clocks (counters, chains, commutator lines)
  // keep their enables, so a gap in i_valid still holds the items in place.
  logic in_valid_r;
  cplx_t in_data_r;
  logic [PHASE_W-1:0] in_phase_r;
  logic in_odd_r;
  logic in_ok_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= '0;
      frames_r <= '0;
      odd_r <= 1'b0;
      in_valid_r <= 1'b0;
      in_phase_r <= '0;
      in_odd_r <= 1'b0;
      in_ok_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_phase_r <= phase_r;
      in_odd_r <= odd_r;
      in_ok_r <= frames_r == FRAMES_W'(FILL_FRAMES);
      if (i_valid) begin
        phase_r <= phase_r + 1'b1;
        if (phase_r == PHASE_W'(DECIMATION - 1)) begin
          odd_r <= !odd_r;
          if (frames_r != FRAMES_W'(FILL_FRAMES)) begin
            frames_r <= frames_r + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_data;
  end

  // ENABLE AND SELECT COPIES
  // Every chain load enable and tap select would otherwise reach hundreds of
  // flops, so each is registered in copies that drive one group of taps.
  logic [PHASE_W-1:0] chain_sel;
  logic [PHASE_W-1:0] next_sel;
  logic [DECIMATION-1:0][GROUPS-1:0] chain_load;
  logic [CHAIN_TAPS-1:0][PHASE_W-1:0] tap_sel;

  assign chain_sel = PHASE_W'(0) - in_phase_r;
  assign next_sel  = PHASE_W'(0) - phase_r;

  for (genvar p = 0; p < DECIMATION; p++) begin : g_load
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      sd_chan_copy u_copy (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_data (i_valid && next_sel == PHASE_W'(p)),
          .o_data (chain_load[p][g])
      );
    end
  end

  for (genvar j = 0; j < CHAIN_TAPS; j++) begin : g_tap_copy
    sd_chan_copy #(
        .WIDTH(PHASE_W)
    ) u_sel (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (next_sel),
        .o_data (tap_sel[j])
    );
  end

  // BRANCH CHAINS
  // Chain p holds x[8n - p - 8j] for tap j. The item of phase t is read from
  // chain -t mod 8 in the same clock that shifts it into that chain, so chain 0
  // takes its newest tap straight from the input register.
  cplx_t tap_view[DECIMATION][CHAIN_TAPS];

  for (genvar p = 0; p < DECIMATION; p++) begin : g_chain
    localparam int unsigned LENGTH = (p == 0) ? CHAIN_TAPS - 1 : CHAIN_TAPS;
    cplx_t chain_r[LENGTH];

    always_ff @(posedge i_clk) begin
      if (chain_load[p][0]) begin
        chain_r[0] <= in_data_r;
      end
      for (int j = 1; j < LENGTH; j++) begin
        if (chain_load[p][j/GROUP_TAPS]) begin
          chain_r[j] <= chain_r[j-1];
        end
      end
    end

    for (genvar j = 0; j < CHAIN_TAPS; j++) begin : g_view
      if (p == 0 && j == 0) begin : g_head
        assign tap_view[p][j] = in_data_r;
      end else if (p == 0) begin : g_shifted
        assign tap_view[p][j] = chain_r[j-1];
      end else begin : g_plain
        assign tap_view[p][j] = chain_r[j];
      end
    end
  end

  // TAP SELECTION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= '0;
      o_tag   <= '0;
    end else begin
      o_valid <= in_valid_r;
      o_tag.phase <= in_phase_r;
      o_tag.ok <= in_ok_r;
      o_tag.swap <= (in_phase_r != '0) ^ in_odd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < CHAIN_TAPS; j++) begin
      o_data[j] <= tap_view[tap_sel[j]][j];
      o_coef[j] <= COEF[PROTOTYPE_START+DECIMATION*j+int'(tap_sel[j])];
    end
  end

`ifndef SYNTHESIS
  // ASSERTIONS
  a_frames_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frames_r <= FRAMES_W'(FILL_FRAMES));
  a_ok_after_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_valid_r && in_ok_r |-> frames_r == FRAMES_W'(FILL_FRAMES));
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_valid);
  a_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !in_valid_r || tap_sel == {CHAIN_TAPS{chain_sel}});
  for (genvar p = 0; p < DECIMATION; p++) begin : g_load_check
    a_load_copies :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        chain_load[p] == {GROUPS{in_valid_r && chain_sel == PHASE_W'(p)}});
  end
`endif

endmodule
