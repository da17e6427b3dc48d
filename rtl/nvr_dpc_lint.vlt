`verilator_config
// Lint waivers of the DPC, each with its reason
// The shared package holds every constant of the block, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*/nvr_dpc_pkg.sv"
// APB4 protection is ignored by the specification
lint_off -rule UNUSEDSIGNAL -file "*/nvr_dpc_top.sv" -match "*i_pprot*"
