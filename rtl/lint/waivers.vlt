`verilator_config

// Each unit includes the shared constants but uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/skh_defs.vh" -match "*"

// The top holds the register port group idle, and leaves the memory port's A/D
// and transaction outputs open, until those units exist. Their inputs are
// unused until then.
lint_off -rule UNUSEDSIGNAL -file "*rtl/skh_top.v" -match "*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/skh_top.v" -match "*"
