rtl/pkg/sd_pkg.sv
rtl/common/sd_ram_sp.sv
rtl/common/sd_ram_tp.sv
rtl/common/sd_ram_model.sv
rtl/common/sd_ram_rows.sv
rtl/common/sd_hdr_fifo.sv
rtl/common/sd_reg_copy.sv
-f rtl/fe/sd_fe.f
-f rtl/chan/sd_chan.f
-f rtl/tune/sd_tune.f
-f rtl/mf/sd_mf.f
-f rtl/det/sd_det.f
-f rtl/est/sd_est.f
-f rtl/trk/sd_trk.f
-f rtl/map/sd_map.f
-f rtl/btp/sd_btp.f
-f rtl/dma/sd_dma.f
-f rtl/regs/sd_regs.f
rtl/top/sd_lane.sv
rtl/top/sd_bdm.sv
