rtl/pkg/sd_pkg.sv
dv/common/sd_tb_math_pkg.sv
rtl/common/sd_reg_copy.sv
rtl/common/sd_ram_sp.sv
rtl/common/sd_ram_model.sv
rtl/common/sd_ram_rows.sv
-f rtl/est/sd_est.f
dv/unit/est/est_tb_pkg.sv
dv/unit/est/tb.sv
