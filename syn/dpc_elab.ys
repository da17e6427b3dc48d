# Elaboration check of the DPC
hierarchy -check -top nvr_dpc_top
proc
# The clock-gate wrapper of each domain holds the only intended latch
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr %u %u %u nvr_dpc_clock_gate*/* %d
select -assert-min 1 nvr_dpc_clock_gate*/t:$dlatch
flatten
opt_clean
check -assert
