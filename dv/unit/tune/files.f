rtl/pkg/sd_pkg.sv
rtl/common/sd_ram_sp.sv
rtl/common/sd_ram_tp.sv
rtl/common/sd_ram_model.sv
rtl/common/sd_ram_rows.sv
-f rtl/tune/sd_tune.f
dv/unit/tune/tb_pkg.sv
dv/unit/tune/tb.sv
