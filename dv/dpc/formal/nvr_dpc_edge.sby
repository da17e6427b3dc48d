# Droop path from sensor code to domain edge at one domain of two sensors, every setting free in
# every cycle, one property per task (unbounded, k-induction of depth 4)
[tasks]
skip_edge
skip_ratio
skip_next_edge
edge_gap
ratio_target
ratio_step
ratio_interval
ratio_floor

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
skip_edge: read_slang -DSYNTHESIS -GCHECK="skip_edge" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
skip_ratio: read_slang -DSYNTHESIS -GCHECK="skip_ratio" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
skip_next_edge: read_slang -DSYNTHESIS -GCHECK="skip_next_edge" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
edge_gap: read_slang -DSYNTHESIS -GCHECK="edge_gap" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
ratio_target: read_slang -DSYNTHESIS -GCHECK="ratio_target" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
ratio_step: read_slang -DSYNTHESIS -GCHECK="ratio_step" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
ratio_interval: read_slang -DSYNTHESIS -GCHECK="ratio_interval" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
ratio_floor: read_slang -DSYNTHESIS -GCHECK="ratio_floor" --top nvr_dpc_edge_formal nvr_dpc_pkg.sv nvr_dpc_sense.sv nvr_dpc_droop.sv nvr_dpc_clock_gate.sv nvr_dpc_clock_domain.sv nvr_dpc_clock.sv nvr_dpc_edge_formal.sv
prep -top nvr_dpc_edge_formal

[files]
../../../rtl/nvr_dpc_pkg.sv
../../../rtl/nvr_dpc_sense.sv
../../../rtl/nvr_dpc_droop.sv
../../../rtl/nvr_dpc_clock_gate.sv
../../../rtl/nvr_dpc_clock_domain.sv
../../../rtl/nvr_dpc_clock.sv
nvr_dpc_edge_formal.sv
