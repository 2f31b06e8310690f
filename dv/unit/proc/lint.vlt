// ============================================================================
// lint.vlt : unit lint waivers for the processor
// ============================================================================

`verilator_config

// The shared package serves every unit, so one unit leaves most of it unused
lint_off -rule UNUSEDPARAM -file "*scw_pkg.sv"

// A processor reads only the profile tables of the settings interface
lint_off -rule UNUSEDSIGNAL -file "*scw_cfg_if.sv"
