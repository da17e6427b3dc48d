# Voltage ADC requests tracked through the OV crowbar (bounded, depth 24)
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top nvr_sense_volt_fv nvr_pkg.sv nvr_sense_volt.sv nvr_sense_volt_fv.sv
prep -top nvr_sense_volt_fv

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_sense_volt.sv
nvr_sense_volt_fv.sv
