rtl/mf/sd_mf.sv
