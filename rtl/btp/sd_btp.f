rtl/btp/sd_btp.sv
