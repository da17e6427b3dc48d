# An enabled rail keeps at least one phase, two rails of four phases
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -GNUM_RAILS=2 -GNUM_PHASES=4 --top nvr_phase_formal nvr_pkg.sv nvr_phase_step.sv nvr_phase_rail.sv nvr_phase_slot.sv nvr_phase.sv nvr_phase_formal.sv
prep -top nvr_phase_formal

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_phase_step.sv
../../rtl/nvr_phase_rail.sv
../../rtl/nvr_phase_slot.sv
../../rtl/nvr_phase.sv
nvr_phase_formal.sv
