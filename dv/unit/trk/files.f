rtl/pkg/sd_pkg.sv
dv/common/sd_tb_math_pkg.sv
rtl/est/sd_est_pkg.sv
dv/common/sd_tb_hdr_pkg.sv
rtl/common/sd_hdr_fifo.sv
-f rtl/trk/sd_trk.f
dv/unit/trk/trk_model.sv
dv/unit/trk/tb.sv
