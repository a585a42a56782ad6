[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL sd_pkg.sv sd_ram_free.sv sd_btp_pkg.sv sd_btp_time_add.sv sd_btp_frame.sv sd_btp_bank.sv btp_frame_fv.sv --top btp_frame_fv
prep -top btp_frame_fv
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
btp_frame_fv.sv
