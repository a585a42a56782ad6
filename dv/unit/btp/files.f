-Idv/unit/btp
-Idv/common
rtl/pkg/sd_pkg.sv
rtl/common/sd_ram_sp.sv
rtl/common/sd_ram_model.sv
rtl/common/sd_ram_rows.sv
-f rtl/btp/sd_btp.f
dv/unit/btp/tb.sv
