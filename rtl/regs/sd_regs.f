rtl/regs/sd_regs_pkg.sv
rtl/regs/sd_regs.sv
