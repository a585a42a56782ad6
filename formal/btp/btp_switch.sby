[tasks]
timer
adv
prove
bmc
cover

[options]
timer: mode prove
timer: depth 1
prove: mode prove
prove: depth 1
adv: mode prove
adv: depth 11
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 24

[engines]
~bmc: smtbmc bitwuzla
bmc: abc bmc3

[script]
timer: read_slang -D SYNTHESIS -D FORMAL -D TIMER_ONLY sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
prove: read_slang -D SYNTHESIS -D FORMAL -D MAIN -D TIMER_PROVED -D SHAPE_PROVED -D ADV_ASSUMED sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
adv: read_slang -D SYNTHESIS -D FORMAL -D ADV_ONLY sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
bmc: read_slang -D SYNTHESIS -D FORMAL -D MAIN sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
cover: read_slang -D SYNTHESIS -D FORMAL -D MAIN sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
prep -top btp_switch_fv
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pkg/sd_pkg.sv
sd_ram_free.sv
../../rtl/btp/sd_btp_pkg.sv
../../rtl/btp/sd_btp_time_add.sv
../../rtl/btp/sd_btp_frame.sv
../../rtl/btp/sd_btp_bank.sv
../../rtl/btp/sd_btp_fetch.sv
../../rtl/btp/sd_btp_issue.sv
../../rtl/btp/sd_btp.sv
btp_switch_dut.svh
btp_switch_track.svh
btp_switch_fv.sv
