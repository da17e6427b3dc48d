# Atomic commits seen from the APB4 port at one domain, one sensor, one event and one rail,
# window ends free while enabled (unbounded, PDR)
[tasks]
commit_edge
commit_copy

[options]
mode prove

[engines]
abc pdr

[script]
commit_edge: read_slang -DSYNTHESIS -GCHECK="commit_edge" --top nvr_dpc_commit_formal nvr_dpc_pkg.sv nvr_sync.sv nvr_dpc_ctrl_apb.sv nvr_dpc_ctrl_settings.sv nvr_dpc_ctrl_status.sv nvr_dpc_ctrl.sv nvr_dpc_commit_formal.sv
commit_copy: read_slang -DSYNTHESIS -GCHECK="commit_copy" --top nvr_dpc_commit_formal nvr_dpc_pkg.sv nvr_sync.sv nvr_dpc_ctrl_apb.sv nvr_dpc_ctrl_settings.sv nvr_dpc_ctrl_status.sv nvr_dpc_ctrl.sv nvr_dpc_commit_formal.sv
prep -top nvr_dpc_commit_formal

[files]
../../../rtl/nvr_dpc_pkg.sv
../../../rtl/nvr_sync.sv
../../../rtl/nvr_dpc_ctrl_apb.sv
../../../rtl/nvr_dpc_ctrl_settings.sv
../../../rtl/nvr_dpc_ctrl_status.sv
../../../rtl/nvr_dpc_ctrl.sv
nvr_dpc_commit_formal.sv
