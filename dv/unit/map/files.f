rtl/pkg/sd_pkg.sv
rtl/common/sd_hdr_fifo.sv
-f rtl/map/sd_map.f
dv/unit/map/tb.sv
