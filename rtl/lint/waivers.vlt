`verilator_config

// Each unit includes the shared constants but uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/skh_defs.vh" -match "*"

// A/D updating is not built, so the memory port's A/D answer pins have no
// reader in the top yet
lint_off -rule PINCONNECTEMPTY -file "*rtl/skh_top.v" -match "*'ad_req_ready_o'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/skh_top.v" -match "*'ad_rsp_*_o'*"
