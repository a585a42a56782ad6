rtl/pkg/sd_pkg.sv
-f rtl/regs/sd_regs.f
dv/unit/regs/tb.sv
