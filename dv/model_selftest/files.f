rtl/pkg/sd_pkg.sv
dv/common/sd_tb_math_pkg.sv
dv/model/sd_model_pkg.sv
dv/common/sd_tb_ifs.sv
dv/common/sd_tb_env_pkg.sv
dv/model_selftest/tb.sv
