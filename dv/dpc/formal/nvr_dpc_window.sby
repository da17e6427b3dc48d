# Window counts, computation bound and publish at one domain of one event and one rail, every
# legal window length, settings moving only at a window end or while disabled (unbounded, PDR)
[tasks]
event_count
publish_time
result_time
margin_time
cap_time

[options]
mode prove

[engines]
abc pdr

[script]
event_count: read_slang -DSYNTHESIS -GCHECK="event_count" --top nvr_dpc_window_formal nvr_dpc_pkg.sv nvr_dpc_meter_estimate.sv nvr_dpc_meter_telem.sv nvr_dpc_meter_scale.sv nvr_dpc_meter.sv nvr_dpc_limit.sv nvr_dpc_cap.sv nvr_dpc_window_formal.sv
publish_time: read_slang -DSYNTHESIS -GCHECK="publish_time" --top nvr_dpc_window_formal nvr_dpc_pkg.sv nvr_dpc_meter_estimate.sv nvr_dpc_meter_telem.sv nvr_dpc_meter_scale.sv nvr_dpc_meter.sv nvr_dpc_limit.sv nvr_dpc_cap.sv nvr_dpc_window_formal.sv
result_time: read_slang -DSYNTHESIS -GCHECK="result_time" --top nvr_dpc_window_formal nvr_dpc_pkg.sv nvr_dpc_meter_estimate.sv nvr_dpc_meter_telem.sv nvr_dpc_meter_scale.sv nvr_dpc_meter.sv nvr_dpc_limit.sv nvr_dpc_cap.sv nvr_dpc_window_formal.sv
margin_time: read_slang -DSYNTHESIS -GCHECK="margin_time" --top nvr_dpc_window_formal nvr_dpc_pkg.sv nvr_dpc_meter_estimate.sv nvr_dpc_meter_telem.sv nvr_dpc_meter_scale.sv nvr_dpc_meter.sv nvr_dpc_limit.sv nvr_dpc_cap.sv nvr_dpc_window_formal.sv
cap_time: read_slang -DSYNTHESIS -GCHECK="cap_time" --top nvr_dpc_window_formal nvr_dpc_pkg.sv nvr_dpc_meter_estimate.sv nvr_dpc_meter_telem.sv nvr_dpc_meter_scale.sv nvr_dpc_meter.sv nvr_dpc_limit.sv nvr_dpc_cap.sv nvr_dpc_window_formal.sv
prep -top nvr_dpc_window_formal

[files]
../../../rtl/nvr_dpc_pkg.sv
../../../rtl/nvr_dpc_meter_estimate.sv
../../../rtl/nvr_dpc_meter_telem.sv
../../../rtl/nvr_dpc_meter_scale.sv
../../../rtl/nvr_dpc_meter.sv
../../../rtl/nvr_dpc_limit.sv
../../../rtl/nvr_dpc_cap.sv
nvr_dpc_window_formal.sv
