// ============================================================================
// nmt_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Package constants serve every unit, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/nmt_pkg.sv"

// The scheduling units that take events and grant backpressure
// and use the time base are not built yet, so the top leaves these unread.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_top.sv" -match "*evt_*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_top.sv" -match "*gnt_ready*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_csr_if.sv" -match "*time_*"
