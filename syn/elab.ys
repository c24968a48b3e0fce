# Whole-design elaboration checks
read_slang -f rtl/svk_demod.f --top svk_demod_top
hierarchy -check -top svk_demod_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
