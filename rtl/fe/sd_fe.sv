// Input conditioning: DC offset removal and band power meter.
module sd_fe
  import sd_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  adc_t           i_adc_i,
    input  adc_t           i_adc_q,
    input  fe_cfg_t        i_cfg,
    output logic           o_valid,
    output cplx_t          o_data,
    output logic    [31:0] o_power,
    output logic           o_power_ready,
    output cplx_t          o_dc
);
endmodule
