rtl/pkg/sd_pkg.sv
rtl/common/sd_ram_sp.sv
-f rtl/btp/sd_btp.f
-f rtl/regs/sd_regs.f
dv/unit/regs/btp/tb.sv
