rtl/nvr_pkg.sv
rtl/nvr_comp_pkg.sv
rtl/nvr_sync.sv
rtl/nvr_ctrl_apb.sv
rtl/nvr_ctrl_coef.sv
rtl/nvr_ctrl_ema.sv
rtl/nvr_ctrl_global.sv
rtl/nvr_ctrl_phase.sv
rtl/nvr_ctrl_rail.sv
rtl/nvr_ctrl.sv
rtl/nvr_sense_volt.sv
rtl/nvr_sense_capture.sv
rtl/nvr_sense_rail_sum.sv
rtl/nvr_sense_current.sv
rtl/nvr_sense.sv
rtl/nvr_comp_gain_table.sv
rtl/nvr_comp_gain.sv
rtl/nvr_comp_mac.sv
rtl/nvr_comp_droop.sv
rtl/nvr_comp_ontime.sv
rtl/nvr_comp_rail.sv
rtl/nvr_comp.sv
rtl/nvr_share_sum.sv
rtl/nvr_share.sv
rtl/nvr_phase_step.sv
rtl/nvr_phase_slot.sv
rtl/nvr_phase_rail.sv
rtl/nvr_phase.sv
rtl/nvr_dpwm_timebase.sv
rtl/nvr_dpwm_geometry.sv
rtl/nvr_dpwm_phase.sv
rtl/nvr_dpwm.sv
rtl/nvr_prot_phase.sv
rtl/nvr_prot_rail.sv
rtl/nvr_prot_log.sv
rtl/nvr_prot.sv
rtl/nvr_top.sv
