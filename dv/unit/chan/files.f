rtl/pkg/sd_pkg.sv
dv/common/sd_tb_math_pkg.sv
-f rtl/chan/sd_chan.f
dv/unit/chan/tb.sv
