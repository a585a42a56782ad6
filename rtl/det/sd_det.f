rtl/det/sd_det_pkg.sv
rtl/det/sd_det_copy.sv
rtl/det/sd_det_scale.sv
rtl/det/sd_det_hist.sv
rtl/det/sd_det_power.sv
rtl/det/sd_det_corr.sv
rtl/det/sd_det.sv
