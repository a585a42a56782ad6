rtl/trk/sd_trk.sv
