`verilator_config
// Lint waivers, one line each with its reason

// Simulation models of the macros only model what the wrappers use
lint_off -rule UNUSEDSIGNAL -file "*/rtl/sim/*"
