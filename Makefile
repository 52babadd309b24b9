# Skomer-HTM checks
include tools/tools.mk

# Lint, called as $(call NAME,file lists,top,NAME=VALUE parameters,waiver file)
verilator_lint = verilator --lint-only -Wall $(4) $(addprefix -f ,$(1)) --top-module $(2) $(addprefix -G,$(3))
slang_lint = slang -Wextra -Werror $(addprefix -f ,$(1)) --top $(2) $(addprefix -G,$(3))

# Model checker, called as $(call model_gen,model,C file) and
# $(call model_cc,C file,binary)
model_gen = rumur --pack-state off --output $(2) $(1)
model_cc = cc -O2 -mcx16 -o $(2) $(1) -lpthread
MODEL_TIMEOUT = 300
MODEL_PASS_TEXT = No error found

# Open tools that CI needs on PATH as well: Yosys, SymbiYosys and its
# solvers for the mutant proofs and make formal
CI_TOOLS += verilator slang yosys sby yices yices-smt2 yosys-abc

SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := ci

BUILD := build
TOP := skh_top
RTL_LIST := rtl/skh_top.f
MACRO_MODELS := dv/models/models.f
LINT_WAIVERS := rtl/lint/waivers.vlt

# Port-only views of the PDK macros, read as black boxes
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
MACRO_VIEWS = $(PLATFORM_DIR)/verilog/fakeram7_64x256.sv

# Lint corners as NAME-VALUE, so that make can take them as target names
LINT_TOP := $(TOP)
LINT_LIST := $(RTL_LIST)
LINT_CORNERS := CORES-2 CORES-8 L2TLB_ENTRIES-512 L2TLB_ENTRIES-2048 WALKERS-2 WALKERS-8
LINT_RUNS = default $(LINT_CORNERS)
corner_params = $(if $(filter default,$(1)),,$(subst -,=,$(1)))

ELAB_TOP := $(TOP)
ELAB_LIST := $(RTL_LIST)

MODEL_DIR := dv/protocol
MODELS = $(wildcard $(MODEL_DIR)/*.m)

export SIM_CHECK SIM_RUN

.PHONY: ci lint test isa elab formal synth model mutants tools-check clean

ci: lint test elab formal mutants

# Lint
lint: $(foreach run,$(LINT_RUNS),lint-verilator.$(run) lint-slang.$(run))

lint-verilator.%:
	@mkdir -p $(BUILD)/lint
	@log=$(BUILD)/lint/verilator.$*.log; \
	if $(call verilator_lint,$(LINT_LIST) $(MACRO_MODELS),$(LINT_TOP),$(call corner_params,$*),$(LINT_WAIVERS)) >$$log 2>&1; \
	then echo "lint verilator $*: clean"; \
	else cat $$log; echo "lint verilator $*: FAILED"; exit 1; fi

lint-slang.%:
	@mkdir -p $(BUILD)/lint
	@log=$(BUILD)/lint/slang.$*.log; \
	if $(call slang_lint,$(LINT_LIST) $(MACRO_MODELS),$(LINT_TOP),$(call corner_params,$*)) >$$log 2>&1; \
	then echo "lint slang $*: clean"; \
	else cat $$log; echo "lint slang $*: FAILED"; exit 1; fi

# Simulation. The full list also runs the instruction-set cross-check.
test:
	@T='$(T)' TEST_OUT=$(BUILD)/test dv/run_tests.sh
	@if [ -z '$(T)' ]; then $(MAKE) --no-print-directory isa; fi

# Single-stage translation of the reference model against Spike
isa:
	@SIM_MODEL='$(SIM_MODEL)' ISA_OUT=$(BUILD)/isa dv/isa/run.sh

# Synthesis lint of the whole design
elab:
	@test -n "$(FLOW_HOME)" || { echo "elab: FLOW_HOME is not set"; exit 1; }
	@for view in $(MACRO_VIEWS); do test -f $$view || { echo "elab: missing macro view $$view"; exit 1; }; done
	@mkdir -p $(BUILD)/elab
	@log=$(BUILD)/elab/elab.log; \
	if $(call syn_lint,$(ELAB_LIST),$(ELAB_TOP),$(ELAB_PARAMS),$(MACRO_VIEWS)) >$$log 2>&1; \
	then echo "elab $(ELAB_TOP): clean"; \
	else cat $$log; echo "elab $(ELAB_TOP): FAILED"; exit 1; fi

# Unit proofs of the shootdown invariant and the token, two at a time.
# P=NAME runs the tasks of one proof.
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 600

formal:
	@P='$(P)' FORMAL_OUT=$(BUILD)/formal FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) dv/formal/run.sh

# Full-size synthesis and timing at the slow corner, outside CI
SYN_DIR = $(BUILD)/synth
SYN_TOP := $(TOP)
SYN_LIST := $(RTL_LIST)
SYN_PARAMS := CORES=8 L2TLB_ENTRIES=2048 WALKERS=6
SYN_SDC := syn/skh_top.sdc syn/skh_top_synth.sdc
SYN_LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SYN_CELL_LIBS = $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYN_MACRO_LIBS = $(SYN_LIB_DIR)/fakeram7_64x256.lib
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_THREADS ?= 4

# The read-set tags of a core are 4,864 bits of flops, over the flow's 4,096,
# because both lookup lanes and the snoop check read them in one cycle and the
# PDK macros have one port.
SYN_MEMORY_BITS := 8192

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for lib in $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS); do test -f $$lib || { echo "synth: missing library $$lib"; exit 1; }; done
	@rm -rf $(SYN_DIR); mkdir -p $(SYN_DIR)
	@log=$(SYN_DIR)/synth.log; \
	if $(call syn_run,$(SYN_DIR),$(SYN_TOP),$(SYN_LIST),$(SYN_PARAMS),$(SYN_SDC),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_DONT_USE),$(SYN_MEMORY_BITS),$(SYN_THREADS)) >$$log 2>&1; \
	then echo "synth $(SYN_TOP): netlist written"; \
	else tail -n 20 $$log; echo "synth $(SYN_TOP): FAILED, see $$log"; exit 1; fi
	@$(SYN_REPORT) $(SYN_DIR)

# Protocol models, outside CI. The message model runs a second time at two
# cores with its walker, A/D, one-retrier and progress checks on, which three
# cores cannot fit.
model: $(patsubst $(MODEL_DIR)/%.m,model.%,$(MODELS)) model.skh_msg_walker
	@test -n "$(MODELS)" || { echo "model: no models in $(MODEL_DIR)"; exit 1; }

$(BUILD)/model/skh_msg_walker.m: $(MODEL_DIR)/skh_msg.m
	@mkdir -p $(@D)
	@sed -e 's/^  CORES: 3;/  CORES: 2;/' -e 's/^  WALKER: false;/  WALKER: true;/' \
	  -e 's/^  PROGRESS: false;/  PROGRESS: true;/' -e 's/^  RETRIER_CHECK: false;/  RETRIER_CHECK: true;/' $< >$@
	@grep -q '^  WALKER: true;' $@ && grep -q '^  CORES: 2;' $@ && grep -q '^  PROGRESS: true;' $@ \
	  && grep -q '^  RETRIER_CHECK: true;' $@ && grep -q '^  AD_UPDATE: true;' $@ \
	  || { echo "model: could not set the walker run's constants"; exit 1; }

model.skh_msg_walker: $(BUILD)/model/skh_msg_walker.m

model.%:
	@dir=$(BUILD)/model/$*; mkdir -p $$dir; \
	src=$(MODEL_DIR)/$*.m; [ -f $$src ] || src=$(BUILD)/model/$*.m; \
	$(call model_gen,$$src,$$dir/$*.c) >$$dir/gen.log 2>&1 || { cat $$dir/gen.log; echo "model $*: does not translate"; exit 1; }; \
	$(call model_cc,$$dir/$*.c,$$dir/$*) >$$dir/cc.log 2>&1 || { cat $$dir/cc.log; echo "model $*: does not compile"; exit 1; }; \
	status=0; timeout $(MODEL_TIMEOUT) $$dir/$* >$$dir/check.log 2>&1 || status=$$?; \
	tail -n 5 $$dir/check.log; \
	if [ $$status -eq 124 ]; then echo "model $*: FAILED, not finished in $(MODEL_TIMEOUT) s"; exit 1; \
	elif [ $$status -ne 0 ] || ! grep -q '$(MODEL_PASS_TEXT)' $$dir/check.log; then echo "model $*: FAILED, see $$dir/check.log"; exit 1; \
	else echo "model $*: passed"; fi

# Mutants of the drawn table
mutants:
	@MUTANT_DIR=$(BUILD)/mutants dv/mutants/run.sh

# Tools that come with the machine
tools-check:
	@missing=0; for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "tools-check: $$tool is not on PATH"; missing=1; }; \
	done; exit $$missing

clean:
	rm -rf $(BUILD)
