rtl/pkg/sd_pkg.sv
dv/common/sd_tb_math_pkg.sv
-f rtl/map/sd_map.f
dv/unit/map/tb.sv
