# Isolated phases stay isolated until a legal clear (unbounded, PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -GNUM_RAILS=2 -GNUM_PHASES=3 --top nvr_prot_fv nvr_pkg.sv nvr_prot_phase.sv nvr_prot_rail.sv nvr_prot_log.sv nvr_prot.sv nvr_prot_fv.sv
prep -top nvr_prot_fv

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_prot_phase.sv
../../rtl/nvr_prot_rail.sv
../../rtl/nvr_prot_log.sv
../../rtl/nvr_prot.sv
nvr_prot_fv.sv
