# Shoot-through, dead time, minimum on and off times, isolation and the first pulse at one rail
# and two phases, periods up to 63 counts and limits up to 15, one property per task (unbounded, PDR)
[tasks]
no_overlap
enable
dead_rise
dead_fall
min_on
min_off
isolated_off
first_pulse

[options]
mode prove

[engines]
abc pdr

[script]
no_overlap: read_slang -DSYNTHESIS -GCHECK="no_overlap" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
enable: read_slang -DSYNTHESIS -GCHECK="enable" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
dead_rise: read_slang -DSYNTHESIS -GCHECK="dead_rise" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
dead_fall: read_slang -DSYNTHESIS -GCHECK="dead_fall" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
min_on: read_slang -DSYNTHESIS -GCHECK="min_on" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
min_off: read_slang -DSYNTHESIS -GCHECK="min_off" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
isolated_off: read_slang -DSYNTHESIS -GCHECK="isolated_off" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
first_pulse: read_slang -DSYNTHESIS -GCHECK="first_pulse" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
prep -top nvr_dpwm_formal

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_dpwm_geometry.sv
../../rtl/nvr_dpwm_timebase.sv
../../rtl/nvr_dpwm_phase.sv
../../rtl/nvr_dpwm.sv
nvr_dpwm_formal.sv
