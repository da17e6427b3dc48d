[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS nvr_pkg.sv nvr_ctrl_apb.sv nvr_ctrl_ema.sv nvr_ctrl_rail.sv nvr_ctrl_coef.sv nvr_ctrl_phase.sv nvr_ctrl_global.sv nvr_ctrl.sv nvr_ctrl_formal.sv --top nvr_ctrl_formal -G NUM_RAILS=1 -G NUM_PHASES=2
prep -top nvr_ctrl_formal

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_ctrl_apb.sv
../../rtl/nvr_ctrl_ema.sv
../../rtl/nvr_ctrl_rail.sv
../../rtl/nvr_ctrl_coef.sv
../../rtl/nvr_ctrl_phase.sv
../../rtl/nvr_ctrl_global.sv
../../rtl/nvr_ctrl.sv
nvr_ctrl_formal.sv
