// ============================================================================
// nmt_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Package constants serve every unit, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/nmt_pkg.sv"
