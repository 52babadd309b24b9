`verilator_config

// Each unit includes the shared constants but uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/include/skh_defs.vh" -match "*"
