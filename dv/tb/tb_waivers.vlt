// ============================================================================
// tb_waivers.vlt : Verilator waivers for the testbench
// ============================================================================

`verilator_config

// Testbench sequences read wide records in part and keep unused fields
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/*"
lint_off -rule UNUSEDPARAM -file "*dv/tb/*"

// Model calls and counters mix int, longint and packed widths on purpose
lint_off -rule WIDTHEXPAND -file "*dv/tb/*"
lint_off -rule WIDTHTRUNC -file "*dv/tb/*"

// Blocking assignments in clocked monitors keep their records in step
lint_off -rule BLKSEQ -file "*dv/tb/*"

// The scoreboard class lives in the testbench package
lint_off -rule DECLFILENAME -file "*dv/tb/tb_pkg.sv"

// Testbench records start from a declared value and are then kept by monitors
lint_off -rule PROCASSINIT -file "*dv/tb/*"

// Each covergroup's sample arguments are declared twice by the tool itself
lint_off -rule VARHIDDEN -file "*dv/tb/tb_cover.sv"
