`verilator_config
// Lint waivers of Assabet-PAS, one line each with its reason

// The size parameters of every unit take their defaults from the package
// constants of the same name
lint_off -rule VARHIDDEN -file "*rtl/pas/*" -match "*hides declaration in upper scope: 'N'"
lint_off -rule VARHIDDEN -file "*rtl/pas/*" -match "*hides declaration in upper scope: 'GROUP_BITS'"
