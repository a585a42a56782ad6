rtl/pkg/sd_pkg.sv
-f rtl/trk/sd_trk.f
dv/unit/trk/trk_model.sv
dv/unit/trk/tb.sv
