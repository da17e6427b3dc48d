# Shoot-through, dead time, minimum on and off times, isolation, and the first pulse with the
# sink period exception, at one rail and two phases, periods up to 63 counts and limits up to 15,
# one property per task (unbounded, PDR, except sink_half, bounded at depth 40)
[tasks]
no_overlap proof
enable proof
dead_rise proof
dead_fall proof
min_on proof
min_off proof
isolated_off proof
first_pulse proof
sink_pulse proof
sink_half

[options]
proof: mode prove
sink_half: mode bmc
sink_half: depth 40

[engines]
proof: abc pdr
sink_half: smtbmc bitwuzla

[script]
no_overlap: read_slang -DSYNTHESIS -GCHECK="no_overlap" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
enable: read_slang -DSYNTHESIS -GCHECK="enable" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
dead_rise: read_slang -DSYNTHESIS -GCHECK="dead_rise" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
dead_fall: read_slang -DSYNTHESIS -GCHECK="dead_fall" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
min_on: read_slang -DSYNTHESIS -GCHECK="min_on" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
min_off: read_slang -DSYNTHESIS -GCHECK="min_off" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
isolated_off: read_slang -DSYNTHESIS -GCHECK="isolated_off" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
first_pulse: read_slang -DSYNTHESIS -GCHECK="first_pulse" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
sink_pulse: read_slang -DSYNTHESIS -GCHECK="sink_pulse" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
sink_half: read_slang -DSYNTHESIS -GCHECK="sink_half" --top nvr_dpwm_formal nvr_pkg.sv nvr_dpwm_geometry.sv nvr_dpwm_timebase.sv nvr_dpwm_phase.sv nvr_dpwm.sv nvr_dpwm_formal.sv
prep -top nvr_dpwm_formal

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_dpwm_geometry.sv
../../rtl/nvr_dpwm_timebase.sv
../../rtl/nvr_dpwm_phase.sv
../../rtl/nvr_dpwm.sv
nvr_dpwm_formal.sv
