rtl/tune/sd_tune_pkg.sv
rtl/tune/sd_tune_coef_pkg.sv
rtl/tune/sd_tune_collect.sv
rtl/tune/sd_tune_mix.sv
rtl/tune/sd_tune_stage.sv
rtl/tune/sd_tune_mac.sv
rtl/tune/sd_tune.sv
