`verilator_config
// Macro simulation models come with the platform's port shapes
lint_off -file "*/dv/macros/*"
lint_off -file "dv/macros/*"
