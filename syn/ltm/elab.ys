read_slang -f rtl/ltm.f --top ant_ltm_top
hierarchy -check -top ant_ltm_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
