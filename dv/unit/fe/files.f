rtl/pkg/sd_pkg.sv
-f rtl/fe/sd_fe.f
dv/unit/fe/tb.sv
