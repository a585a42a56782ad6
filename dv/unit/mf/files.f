rtl/pkg/sd_pkg.sv
-f rtl/mf/sd_mf.f
dv/unit/mf/tb_mf_pkg.sv
dv/unit/mf/tb.sv
