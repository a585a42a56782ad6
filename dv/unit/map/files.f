rtl/pkg/sd_pkg.sv
-f rtl/map/sd_map.f
dv/unit/map/tb.sv
