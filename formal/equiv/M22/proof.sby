[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top miter sd_pkg.sv sd_mf_coeffs_pkg.sv sd_mf_pkg.sv sd_mf_loop.sv mutant.sv miter.sv
prep -top miter
memory_map
opt -fast

[files]
@ROOT@/rtl/pkg/sd_pkg.sv
@ROOT@/rtl/mf/sd_mf_coeffs_pkg.sv
@ROOT@/rtl/mf/sd_mf_pkg.sv
@ROOT@/rtl/mf/sd_mf_loop.sv
mutant.sv
miter.sv
