-f rtl/sd_bdm.f
+incdir+dv/common
+incdir+dv/top
dv/common/sd_tb_math_pkg.sv
dv/model/sd_model_pkg.sv
dv/common/sd_tb_ifs.sv
dv/common/sd_tb_env_pkg.sv
dv/common/sd_tb_port_checker.sv
dv/top/sd_top_lane_tap.sv
dv/top/sd_top_pkg.sv
dv/top/tb.sv
