read_slang -D SYNTHESIS -D FORMAL @ROOT@/rtl/pkg/sd_pkg.sv @ROOT@/rtl/regs/sd_regs_pkg.sv @ROOT@/rtl/regs/sd_regs.sv mutant.sv miter.sv --top miter
prep -top miter
flatten
memory_map
opt -fast
techmap
opt -fast

# Both copies start from one state, so every register without a reset
# value starts at zero. Undefined constants are zero in both copies too.
setundef -zero
setundef -zero -init

# As SymbiYosys prepares a model for its abc engines
async2sync
chformal -assume -early
formalff -setundef -clk2ff -ff2anyinit -hierarchy
chformal -live -fair -cover -remove
setundef -undriven -anyseq
opt -fast
dffunmap
aigmap
opt_clean
write_aiger -I -B -zinit miter.aig
