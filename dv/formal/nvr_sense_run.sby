# Runs of lone clipped samples in one capture block, PERIOD up to 6 (unbounded, PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top nvr_sense_run_fv nvr_pkg.sv nvr_sense_capture.sv nvr_sense_run_fv.sv
prep -top nvr_sense_run_fv

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_sense_capture.sv
nvr_sense_run_fv.sv
