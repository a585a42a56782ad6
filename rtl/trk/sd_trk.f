rtl/trk/sd_trk_sine_pkg.sv
rtl/trk/sd_trk_sincos.sv
rtl/trk/sd_trk_gain.sv
rtl/trk/sd_trk.sv
