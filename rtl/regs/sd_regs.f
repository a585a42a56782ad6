rtl/regs/sd_regs.sv
