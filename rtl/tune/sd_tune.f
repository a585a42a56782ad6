rtl/tune/sd_tune.sv
