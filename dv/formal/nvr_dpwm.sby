# Shoot-through, dead time, minimum on and off times and isolation at one rail and two phases (unbounded, PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
prep -top nvr_dpwm_formal

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_dpwm_geometry.sv
../../rtl/nvr_dpwm_timebase.sv
../../rtl/nvr_dpwm_phase.sv
../../rtl/nvr_dpwm.sv
nvr_dpwm_formal.sv
