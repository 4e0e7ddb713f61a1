// ============================================================================
// nmt_lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// Package constants serve every unit, so each build leaves some unused.
lint_off -rule UNUSEDPARAM -file "*/nmt_pkg.sv"

// The scheduler writes released flows through its event port, so the release
// port of the flow table is tied off and its phase and walk outputs are unread.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_flowtab_rel_if.sv"

// The register map counts replays and bank stalls of the release list, and
// has no counter for its other performance events.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_release_if.sv" -match "*perf_push*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_release_if.sv" -match "*perf_release*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_release_if.sv" -match "*perf_blocked*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_release_if.sv" -match "*perf_engine_stall*"

// The list time of the release list needs only the low 40 bits of the time
// base, and only its bound checker reads the whole ns.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_release_if.sv" -match "*front_time*"

// The scheduler never reads a flow record through the command port, and
// walks no tenant flow list, so these responses are unread.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_flowtab_cmd_if.sv" -match "*read_rsp_*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_flowtab_cmd_if.sv" -match "*link_rsp_head*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_flowtab_cmd_if.sv" -match "*link_rsp_next*"


// Keys of responses that the scheduler takes as full tags, and list outputs
// that serve only the release list (head reports) or no counter yet.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_vtime_if.sv" -match "*rsp_finish_key*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_shaper_if.sv" -match "*rsp_release_key*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_olist_if.sv" -match "*head_*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_olist_if.sv" -match "*perf_op*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_olist_if.sv" -match "*perf_hazard_stall*"
lint_off -rule UNUSEDSIGNAL -file "*/nmt_olist_if.sv" -match "*rsp_tag*"

// A class decision takes only the tenant id from the tenant list, because the
// scheduler keeps the tenant's tags in its own table.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_olist_if.sv" -match "*rsp_entry*"

// A list key is a slice of a stored tag, so the other tag bits are unread.
lint_off -rule UNUSEDSIGNAL -file "*/nmt_sched_pkg.sv" -match "*tag*"
