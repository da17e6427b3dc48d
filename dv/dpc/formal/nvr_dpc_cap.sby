# Cap ratio and integrator clamps with free margins and gains, settings moving only at a window
# end (unbounded, k-induction of depth 3)
[tasks]
cap_range
integrator_range

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
cap_range: read_slang -DSYNTHESIS -GCHECK="cap_range" --top nvr_dpc_cap_formal nvr_dpc_pkg.sv nvr_dpc_cap.sv nvr_dpc_cap_formal.sv
integrator_range: read_slang -DSYNTHESIS -GCHECK="integrator_range" --top nvr_dpc_cap_formal nvr_dpc_pkg.sv nvr_dpc_cap.sv nvr_dpc_cap_formal.sv
prep -top nvr_dpc_cap_formal

[files]
../../../rtl/nvr_dpc_pkg.sv
../../../rtl/nvr_dpc_cap.sv
nvr_dpc_cap_formal.sv
