read_slang -f rtl/ant.f --top ant_top
hierarchy -check -top ant_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
