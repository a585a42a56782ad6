rtl/mf/sd_mf_coeffs_pkg.sv
rtl/mf/sd_mf_pkg.sv
rtl/mf/sd_mf_fir.sv
rtl/mf/sd_mf_farrow.sv
rtl/mf/sd_mf_loop.sv
rtl/mf/sd_mf.sv
