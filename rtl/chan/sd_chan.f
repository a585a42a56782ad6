rtl/chan/sd_chan_coeffs_pkg.sv
rtl/chan/sd_chan_pkg.sv
rtl/chan/sd_chan_copy.sv
rtl/chan/sd_chan_poly.sv
rtl/chan/sd_chan_mac.sv
rtl/chan/sd_chan_fft_stage.sv
rtl/chan/sd_chan.sv
