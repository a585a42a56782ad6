rtl/pkg/sd_pkg.sv
-f rtl/chan/sd_chan.f
dv/unit/chan/tb.sv
