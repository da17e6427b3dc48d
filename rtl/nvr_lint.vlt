`verilator_config
// Lint waivers, each with its reason
// The shared package holds every constant of the block, and each unit uses a subset
lint_off -rule UNUSEDPARAM -file "*/nvr_pkg.sv"
