[tasks]
prove
adv
cover

[options]
prove: mode prove
prove: depth 1
adv: mode prove
adv: depth 11
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SYNTHESIS -D FORMAL -D ADV_ASSUMED sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
adv: read_slang -D SYNTHESIS -D FORMAL -D ADV_ONLY sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
cover: read_slang -D SYNTHESIS -D FORMAL sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv sd_btp_fetch.sv sd_btp_issue.sv sd_btp.sv btp_switch_fv.sv --top btp_switch_fv
prep -top btp_switch_fv
cutpoint t:$mul
cutpoint w:u_btp.u_issue.last_end_r w:u_btp.u_issue.chain_r w:u_btp.u_issue.lowered_r w:u_btp.u_issue.need_left_r w:u_btp.u_issue.noted_left_r w:u_btp.u_issue.lane_count_r w:u_btp.u_issue.unnoted_r w:u_btp.u_issue.fifo_rd_r w:u_btp.u_issue.fifo_wr_r w:u_btp.u_issue.seq_r
cutpoint w:u_btp.u_fetch.slot_r w:u_btp.u_fetch.errors_r w:u_btp.u_fetch.errors8_r w:u_btp.u_fetch.errors_scan_r w:u_btp.u_fetch.errors_job_r w:u_btp.u_fetch.chain3_r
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
btp_switch_fv.sv
