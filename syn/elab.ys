# Elaboration check of the whole design
hierarchy -check -top nvr_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
