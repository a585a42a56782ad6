rtl/chan/sd_chan.sv
