# Tool commands and options, included by the Makefile

# Simulator, with {files}, {top} and {seed} filled in for each test.
# The design under test is the instance dut of the testbench top, and it
# starts from a random two-state value drawn from the test seed.
SIM_CHECK = poppy sim --lint-only -f {files} --top {top}
SIM_RUN = poppy sim -f {files} --top {top} --seed {seed} --two-state=random:{seed} --two-state-scope {top}.dut

# Lint, called as $(call NAME,file lists,top,NAME=VALUE parameters,waiver file)
verilator_lint = verilator --lint-only -Wall $(4) $(addprefix -f ,$(1)) --top-module $(2) $(addprefix -G,$(3))
slang_lint = slang -Wextra -Werror $(addprefix -f ,$(1)) --top $(2) $(addprefix -G,$(3))

# Synthesis lint, called as $(call syn_lint,file list,top,parameters,black boxes).
# It refuses latches, loops, undriven and multiply driven nets, and reads
# macros from their port-only views.
syn_lint = gatesyn lint --rules chip --no-latches --empty-blackboxes $(addprefix --ours ,$(4)) --top $(2) $(addprefix -G,$(3)) -f $(1)

# Model checker, called as $(call model_gen,model,C file) and
# $(call model_cc,C file,binary)
model_gen = rumur --output $(2) $(1)
model_cc = cc -O2 -mcx16 -o $(2) $(1) -lpthread
MODEL_TIMEOUT = 300
MODEL_PASS_TEXT = No error found

# Commands that CI needs on PATH and cannot install
CI_TOOLS = poppy verilator slang gatesyn
