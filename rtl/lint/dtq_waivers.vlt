// =============================================================================
// dtq_waivers.vlt : Verilator lint waivers for every build
// =============================================================================

`verilator_config

// Assertions disable on the asynchronous reset; that read is not a design path
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_ni*"

// The synchronized reset reaches the same assertion terms through every unit
lint_off -rule SYNCASYNCNET -file "*dtq_rst_sync.sv"
