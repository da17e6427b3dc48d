# Dead-phase isolation by lone clipped captures, and the crowbar ended by a voltage ADC timeout (unbounded, PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top nvr_prot_dead_fv nvr_pkg.sv nvr_prot_phase.sv nvr_prot_rail.sv nvr_prot_dead_fv.sv
prep -top nvr_prot_dead_fv

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_prot_phase.sv
../../rtl/nvr_prot_rail.sv
nvr_prot_dead_fv.sv
