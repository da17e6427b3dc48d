# Compensator MAC slots and update bound at one rail, the small build (unbounded, PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -GNUM_RAILS=1 --top nvr_comp_formal nvr_pkg.sv nvr_comp_pkg.sv nvr_comp_gain_table.sv nvr_comp_gain.sv nvr_comp_mac.sv nvr_comp_droop.sv nvr_comp_ontime.sv nvr_comp_rail.sv nvr_comp.sv nvr_comp_formal.sv
prep -top nvr_comp_formal

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_comp_pkg.sv
../../rtl/nvr_comp_gain_table.sv
../../rtl/nvr_comp_gain.sv
../../rtl/nvr_comp_mac.sv
../../rtl/nvr_comp_droop.sv
../../rtl/nvr_comp_ontime.sv
../../rtl/nvr_comp_rail.sv
../../rtl/nvr_comp.sv
nvr_comp_formal.sv
