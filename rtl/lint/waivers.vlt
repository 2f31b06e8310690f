// ============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package constants serve every unit, the model and the benches, and no single
// build uses each of them
lint_off -rule UNUSEDPARAM -file "*rtl/scw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/scw_regmap_pkg.sv"

// The exit interface carries the whole row-block descriptor, of which the
// deframer reads only the coverage fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/scw_exit_if.sv" -match "*'desc'*"
