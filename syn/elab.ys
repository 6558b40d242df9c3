# Elaboration check of the whole block
read_slang -D SYNTHESIS -I rtl/lib -f rtl/qd_top.f --top qd_top
hierarchy -check -top qd_top
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$_DLATCH_* t:$_DLATCHSR_*
stat
