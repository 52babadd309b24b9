# Tool commands and options, included by the Makefile

# Simulator, with {files}, {top} and {seed} filled in for each test.
# The design under test is the instance dut of the testbench top, and it
# starts from a random two-state value drawn from the test seed.
SIM_CHECK = poppy sim --lint-only -f {files} --top {top}
SIM_RUN = poppy sim -f {files} --top {top} --seed {seed} --two-state=random:{seed} --two-state-scope {top}.dut

# The same runs as rows of a batch over one file list and top ({rows} holds a
# row a test, results go to {out}). The batch builds each distinct set of
# compile options once, and the start-state seed is one of them, so the
# runner gives every test of a configuration the same {state}.
SIM_BATCH = poppy batch --plain -f {files} --top {top} --lanes {rows} --out {out} -j {jobs}
SIM_ROW = --two-state=random:{state} --two-state-scope {top}.dut --seed {seed}

# Synthesis lint, called as $(call syn_lint,file list,top,parameters,black boxes).
# It refuses latches, loops, undriven and multiply driven nets, and reads
# macros from their port-only views.
syn_lint = gatesyn lint --rules chip --no-latches --empty-blackboxes $(addprefix --ours ,$(4)) --top $(2) $(addprefix -G,$(3)) -f $(1)

# Commands that CI needs on PATH and cannot install
CI_TOOLS = poppy gatesyn

# Simulator for a testbench with no design under test, as the reference-model
# side of the instruction-set cross-check
SIM_MODEL = poppy sim -f {files} --top {top} --seed {seed}

# Synthesis and pre-placement timing, called as $(call syn_run,output folder,
# top,file list,parameters,constraint files,Liberty files,cells not to use,
# memory limit in bits,threads), and the summary of its reports
syn_run = gatesyn tools/syn.tcl $(1) $(2) $(3) '$(4)' '$(5)' '$(6)' '$(7)' $(8) $(9)
SYN_REPORT = tools/syn_report.sh
