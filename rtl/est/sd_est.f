rtl/est/sd_est.sv
