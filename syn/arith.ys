read_slang -D SYNTHESIS -f rtl/sd_bdm.f --top sd_bdm
hierarchy -check -top sd_bdm
proc
flatten
opt_expr
opt_clean
wreduce
opt_clean
memory -nomap
opt_clean
