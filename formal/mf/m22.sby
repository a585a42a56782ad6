[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --top m22_harness sd_pkg.sv sd_mf_coeffs_pkg.sv sd_mf_pkg.sv sd_mf_loop.sv sd_mf_loop_m22.sv m22_harness.sv
prep -top m22_harness
memory_map
opt -fast

[files]
@ROOT@/rtl/pkg/sd_pkg.sv
@ROOT@/rtl/mf/sd_mf_coeffs_pkg.sv
@ROOT@/rtl/mf/sd_mf_pkg.sv
@ROOT@/rtl/mf/sd_mf_loop.sv
@ROOT@/formal/mf/m22_harness.sv
@GATE@
