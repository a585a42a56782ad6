rtl/det/sd_det.sv
