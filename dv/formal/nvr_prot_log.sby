# Fault log loses no record without overflow (unbounded, PDR)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -GNUM_RAILS=2 -GNUM_PHASES=3 --top nvr_prot_log_fv nvr_pkg.sv nvr_prot_log.sv nvr_prot_log_fv.sv
prep -top nvr_prot_log_fv

[files]
../../rtl/nvr_pkg.sv
../../rtl/nvr_prot_log.sv
nvr_prot_log_fv.sv
