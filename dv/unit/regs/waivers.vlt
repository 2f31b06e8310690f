// ============================================================================
// waivers.vlt : lint waivers for the register testbench
// ============================================================================

`verilator_config

// Package constants serve other units, which this bench does not build.
lint_off -rule UNUSEDPARAM -file "*/scw_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/scw_regmap_pkg.sv"

// Bench loop indices and scratch words are wider than the arrays they index.
lint_off -rule UNUSEDSIGNAL -file "*tb_*.sv"

// The RAM bench keeps its case module beside the top.
lint_off -rule DECLFILENAME -file "*tb_ram.sv"
