rtl/pkg/sd_pkg.sv
dv/common/sd_tb_math_pkg.sv
rtl/est/sd_est_pkg.sv
dv/common/sd_tb_hdr_pkg.sv
rtl/common/sd_ram_sp.sv
rtl/common/sd_ram_tp.sv
rtl/common/sd_ram_model.sv
rtl/common/sd_ram_rows.sv
-f rtl/dma/sd_dma.f
dv/unit/dma/tb_pkg.sv
dv/unit/dma/tb.sv
