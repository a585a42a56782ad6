read_slang -D SYNTHESIS -f rtl/sd_bdm.f --top sd_bdm
hierarchy -check -top sd_bdm
proc
flatten
opt
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat
