rtl/nvr_dpc_pkg.sv
rtl/nvr_sync.sv
rtl/nvr_dpc_clock_gate.sv
rtl/nvr_dpc_sense.sv
rtl/nvr_dpc_droop.sv
rtl/nvr_dpc_clock_domain.sv
rtl/nvr_dpc_clock.sv
rtl/nvr_dpc_meter_estimate.sv
rtl/nvr_dpc_meter_telem.sv
rtl/nvr_dpc_meter_scale.sv
rtl/nvr_dpc_meter.sv
rtl/nvr_dpc_limit.sv
rtl/nvr_dpc_cap.sv
rtl/nvr_dpc_ctrl_apb.sv
rtl/nvr_dpc_ctrl_settings.sv
rtl/nvr_dpc_ctrl_status.sv
rtl/nvr_dpc_ctrl.sv
rtl/nvr_dpc_top.sv
