rtl/fe/sd_fe.sv
