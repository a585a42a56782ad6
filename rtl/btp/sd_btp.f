rtl/btp/sd_btp_pkg.sv
rtl/btp/sd_btp_time_add.sv
rtl/btp/sd_btp_frame.sv
rtl/btp/sd_btp_bank.sv
rtl/btp/sd_btp_fetch.sv
rtl/btp/sd_btp_issue.sv
rtl/btp/sd_btp.sv
