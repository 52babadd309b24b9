# Skomer-HTM checks
include tools/tools.mk
include tools/backend.mk

# Lint, called as $(call NAME,file lists,top,NAME=VALUE parameters,waiver file)
verilator_lint = verilator --lint-only -Wall $(4) $(addprefix -f ,$(1)) --top-module $(2) $(addprefix -G,$(3))
slang_lint = slang -Wextra -Werror $(addprefix -f ,$(1)) --top $(2) $(addprefix -G,$(3))

# Model checker, called as $(call model_gen,model,C file) and
# $(call model_cc,C file,binary). MODEL_THREADS 0 lets the checker use every
# hardware thread.
MODEL_THREADS ?= 0
model_gen = rumur --pack-state off --threads $(MODEL_THREADS) --output $(2) $(1)
model_cc = cc -O2 -mcx16 -o $(2) $(1) -lpthread
MODEL_TIMEOUT = 300
MODEL_PASS_TEXT = No error found

# Open tools that CI needs on PATH as well: Yosys, SymbiYosys and its
# solvers for the mutant proofs and make formal
CI_TOOLS += verilator slang yosys sby yices yices-smt2 bitwuzla yosys-abc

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

export SIM_CHECK SIM_RUN SIM_BATCH SIM_ROW

# Coverage build in Verilator, one a testbench configuration. Line coverage
# includes the branch points. The run script compiles the C++ itself, with
# COVERAGE_CXX_OPT, so that the compiles of all builds share the jobs.
# Loops are unrolled as by default, because with --unroll-count 2 the
# shootdown unit testbench fails in Verilator where it passes otherwise.
COVERAGE_BUILD = verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique dv/coverage/bench.vlt
COVERAGE_CXX_OPT = OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
export COVERAGE_BUILD COVERAGE_CXX_OPT

.PHONY: ci lint test isa elab formal coverage synth pnr gates gates-sim model mutants tools-check clean

ci: lint test elab formal mutants coverage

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

# Line, branch and user coverage by unit. The ci scope runs the leaf and unit
# tests with the top-level tests of dv/coverage/ci.list, the full scope the
# whole regression.
COVERAGE_SCOPE ?= ci

coverage:
	@COVERAGE_OUT=$(BUILD)/coverage COVERAGE_SCOPE=$(COVERAGE_SCOPE) dv/coverage/run.sh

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

# Layout of units at 533 MHz on ASAP7, outside CI. The whole block is far
# past what the flow takes in one piece, so each unit is synthesized and laid
# out alone, under syn/pnr/skh_unit.sdc. Units past 40,000 cells at full size
# are built with fewer cores.
PNR_DIR = $(BUILD)/pnr
PNR_UNITS ?= skh_adupd skh_mport skh_fair skh_shoot skh_csr skh_txctl \
  skh_l1tlb skh_l1tlb_tlb skh_txset skh_txset_rset skh_txset_wset skh_txset_data skh_txset_snp \
  skh_l2tlb_bank skh_l2tlb_ctxtab skh_l2tlb_sparray skh_l2tlb_fill skh_l2tlb_mq skh_l2tlb_replay \
  skh_walk_engine skh_wcache_array skh_wcache_array_s1 skh_walk_alloc skh_walk skh_l2tlb skh_rst_sync
PNR_CONFIG := syn/pnr/config.mk
PNR_SDC := syn/pnr/skh_unit.sdc
PNR_THREADS ?= 4
PNR_EQ_BUDGET ?= 1800
PNR_PARAMS.skh_adupd := CORES=2 WALKERS=6
PNR_PARAMS.skh_mport := CORES=8
PNR_PARAMS.skh_fair := CORES=8
PNR_PARAMS.skh_shoot := CORES=8
PNR_PARAMS.skh_csr := CORES=8 L2TLB_ENTRIES=2048 WALKERS=6
PNR_PARAMS.skh_txctl := CORE_ID=0
PNR_PARAMS.skh_l2tlb_bank := CORES=8 SETS=64

# The L1 TLB and the transaction set are past 40,000 cells, so they are laid
# out in parts. One TLB of the L1 is laid out with the DTLB's two lanes and
# four miss buffers at 16 entries, because at 32 entries it is past the limit
# too. A part without parameters is given as -. The transaction set has no
# size parameter, so it is also laid out whole at full size (about 56,000
# cells), with the two RAM macros of its data path.
# The whole L1 TLB is laid out with both TLBs at 16 entries. At full size its
# DTLB ready outputs meet the top's 60% output budget with about 4 ps to
# spare at WC.
PNR_PARAMS.skh_l1tlb := CORE_ID=0 D_ENTRIES=16 I_ENTRIES=16
PNR_PARAMS.skh_l1tlb_tlb := ENTRIES=16 LANES=2 BUFS=4 ID_BASE=0
PNR_PARAMS.skh_txset := CORE_ID=0
PNR_PARAMS.skh_txset_rset := -
PNR_PARAMS.skh_txset_wset := -
PNR_PARAMS.skh_txset_data := -
PNR_PARAMS.skh_txset_snp := CORE_ID=0

# The walker pool is past 40,000 cells at any size, because its two walk-cache
# arrays alone hold about 80,000, so we also lay out a walker, each array and
# the allocator on their own.
PNR_PARAMS.skh_walk_engine := CORES=8
PNR_PARAMS.skh_wcache_array := G_STAGE=1 DATA_W=41 WALKER_W=3
PNR_TOP.skh_wcache_array_s1 := skh_wcache_array
PNR_PARAMS.skh_wcache_array_s1 := G_STAGE=0 DATA_W=39 WALKER_W=3
PNR_PARAMS.skh_walk_alloc := CORES=8 WALKERS=6

# The whole pool at two cores and two walkers (some 120,000 cells) brings its
# own logic into a layout, among it the shootdown registers, the read queues
# and the arbiters of the memory, A/D and done ports. The walk caches have no
# size parameter and keep their 64 entries each.
PNR_PARAMS.skh_walk := CORES=2 WALKERS=2

# Units whose equivalence is proved from the reset. Synthesis drops the
# walker's address bits that stay 0 after reset (PTE addresses are 8-byte
# aligned), so without the reset the reference may start in a state that the
# routed netlist cannot reach.
PNR_EQ_RESET.skh_walk_engine := rst_n
PNR_EQ_RESET.skh_walk := rst_n

# The rest of the L2 TLB, a unit a submodule. The context table and the
# replay queue are past 40,000 cells at eight cores and are built smaller.
# The superpage array has no parameters, and the miss queue is past the limit
# at any core count, so both are laid out at full size.
PNR_PARAMS.skh_l2tlb_ctxtab := PORTS=2
PNR_PARAMS.skh_l2tlb_sparray := -
PNR_PARAMS.skh_l2tlb_fill := SETS=64
PNR_PARAMS.skh_l2tlb_mq := CORES=8
PNR_PARAMS.skh_l2tlb_replay := CORES=6

# The whole L2 TLB at two cores. At 512 entries each bank row is 4,096 bits,
# which the RAM wrapper builds from flops, and the unit comes to some 410,000
# cells. At 1,024 entries the banks take their sixteen RAM macros as at full
# size, and the unit is some 230,000 cells and needs less memory.
PNR_PARAMS.skh_l2tlb := CORES=2 L2TLB_ENTRIES=1024

# The whole top at the sizes of make gates, under the top's own constraints.
# It is nearly 900,000 cells, far past what the flow finishes in an hour here,
# so it is left out of PNR_UNITS and runs only by name.
PNR_PARAMS.skh_top := CORES=2 L2TLB_ENTRIES=512 WALKERS=2
PNR_SDC.skh_top := syn/skh_top.sdc

# The top holds no logic of its own beside wiring and its reset synchronizer,
# which is laid out alone. Its two flops need a die of a fixed size, because
# the power grid's straps do not fit into the core that the utilization gives.
PNR_PARAMS.skh_rst_sync := -
PNR_FLOW.skh_rst_sync := CORE_UTILIZATION= DIE_AREA="0 0 20 20" CORE_AREA="2 2 18 18"

# The memory port has some 8,800 pins, which need a larger die than its cells
PNR_FLOW.skh_mport := CORE_UTILIZATION=30

# At 45% the router left three end-of-line spacing violations on M2 in the
# L2 TLB bank
PNR_FLOW.skh_l2tlb_bank := CORE_UTILIZATION=40

# The whole L2 TLB holds the sixteen macros of its banks, so it starts at the
# bank's utilization
PNR_FLOW.skh_l2tlb := CORE_UTILIZATION=40

pnr: $(addprefix pnr.,$(PNR_UNITS))

pnr-eq.%: export EQ_JOB = $(call eq_job,$(call pnr_top,$*),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(PNR_EQ_BUDGET),$(PNR_EQ_RESET.$*),$(PNR_EQ_X_ANY.$*))

pnr_params = $(filter-out -,$(PNR_PARAMS.$(1)))

# A unit laid out twice with other parameters has a name of its own, and
# PNR_TOP gives its module
pnr_top = $(or $(PNR_TOP.$(1)),$(1))

# A unit with ports of the top can take its own constraints in PNR_SDC.unit
pnr_sdc = $(or $(PNR_SDC.$(1)),$(PNR_SDC))

pnr.%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test "$(origin PNR_PARAMS.$*)" != undefined || { echo "pnr $*: PNR_PARAMS.$* is not set"; exit 1; }
	@dir=$(abspath $(PNR_DIR))/$*; rm -rf $$dir; mkdir -p $$dir/synth $$dir/eq/in; \
	start=$$(date +%s); \
	if $(call syn_run_stages,$$dir/synth,$(call pnr_top,$*),$(SYN_LIST),$(call pnr_params,$*),$(call pnr_sdc,$*) syn/skh_top_synth.sdc,$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_DONT_USE),$(SYN_MEMORY_BITS),$(PNR_THREADS),$$dir/eq/in/stages) >$$dir/synth/synth.log 2>&1; \
	then echo "pnr $*: synthesized with $(PNR_PARAMS.$*)"; \
	else tail -n 20 $$dir/synth/synth.log; echo "pnr $*: FAILED in synthesis"; exit 1; fi; \
	$(SYN_REPORT) $$dir/synth | head -n 2 || true; \
	results=$$dir/flow/results/asap7/$(call pnr_top,$*)/base; mkdir -p $$results; \
	cp $$dir/synth/$(call pnr_top,$*).v $$results/1_2_yosys.v; cp $(call pnr_sdc,$*) $$results/1_2_yosys.sdc; \
	if $(call pnr_flow,$(abspath $(PNR_CONFIG)),$$dir/flow,$$results,$(call pnr_top,$*),$$dir/synth/$(call pnr_top,$*).v,$(PNR_THREADS),SDC_FILE=$(abspath $(call pnr_sdc,$*)) $(PNR_FLOW.$*)) >$$dir/flow.log 2>&1; \
	then echo "pnr $*: routed in $$(( ($$(date +%s) - start) / 60 )) min"; \
	else tail -n 30 $$dir/flow.log; echo "pnr $*: FAILED in the flow, see $$dir/flow.log"; exit 1; fi; \
	status=0; syn/pnr/pnr_report.sh $* $$dir/flow/reports/asap7/$(call pnr_top,$*)/base || status=1; \
	$(MAKE) --no-print-directory pnr-eq.$* || status=1; \
	echo "pnr $*: $$(( ($$(date +%s) - start) / 60 )) min in all"; \
	exit $$status

# Equivalence of a routed unit with its RTL, on the results of make pnr
pnr-eq.%:
	@dir=$(abspath $(PNR_DIR))/$*; routed=$$dir/flow/results/asap7/$(call pnr_top,$*)/base/6_final.v; \
	test -f $$routed || { echo "pnr $*: no routed netlist, run make pnr"; exit 1; }; \
	test -d $$dir/eq/in/stages || { echo "pnr $*: no synthesis stages, run make pnr"; exit 1; }; \
	rm -f $$dir/eq/in/ref.v $$dir/eq/in/ref.v.boxes $$dir/eq/in/routed.v $$dir/eq/report.json $$dir/eq/proof.log; \
	$(call eq_ref,$(SYN_LIST),$(call pnr_top,$*),$(call pnr_params,$*),$$dir/eq/in/ref.v,$(SYN_MACRO_LIBS)) >$$dir/eq/ref.log 2>&1 \
	  || { cat $$dir/eq/ref.log; echo "pnr $*: FAILED to write the reference"; exit 1; }; \
	cp $$routed $$dir/eq/in/routed.v; \
	printf '%s\n' "$$EQ_JOB" >$$dir/eq/job.yaml; \
	start=$$(date +%s); status=0; ( $(call eq_run,$$dir/eq,job.yaml) ) >$$dir/eq/run.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then echo "pnr $*: routed netlist proved equal to the RTL in $$(( $$(date +%s) - start )) s"; \
	else tail -n 5 $$dir/eq/run.log; echo "pnr $*: equivalence FAILED with exit $$status"; exit 1; fi

# Gate-level simulation of the synthesized top at reduced sizes, outside CI:
# one top-level test of the regression list, and the reset from x
GATES_DIR = $(BUILD)/gates
GATES_CORES := 2
GATES_L2TLB_ENTRIES := 512
GATES_WALKERS := 2
GATES_PARAMS = CORES=$(GATES_CORES) L2TLB_ENTRIES=$(GATES_L2TLB_ENTRIES) WALKERS=$(GATES_WALKERS)
GATES_DEFINES = +define+TB_CORES=$(GATES_CORES) +define+TB_L2TLB_ENTRIES=$(GATES_L2TLB_ENTRIES) +define+TB_WALKERS=$(GATES_WALKERS) +define+TB_NETLIST
GATES_TEST ?= top_random
GATES_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATES_SEED := 7

gates:
	@test -n "$(FLOW_HOME)" || { echo "gates: FLOW_HOME is not set"; exit 1; }
	@for model in $(GATES_CELL_MODELS); do test -f $$model || { echo "gates: missing cell model $$model"; exit 1; }; done
	@test "$(words $(GATES_CELL_MODELS))" -eq 6 || { echo "gates: expected five cell model files and empty.v"; exit 1; }
	@dir=$(GATES_DIR); rm -rf $$dir; mkdir -p $$dir/synth; \
	if $(call syn_run,$$dir/synth,$(TOP),$(RTL_LIST),$(GATES_PARAMS),$(SYN_SDC),$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS),$(SYN_DONT_USE),$(SYN_MEMORY_BITS),$(SYN_THREADS)) >$$dir/synth/synth.log 2>&1; \
	then echo "gates: synthesized $(TOP) with $(GATES_PARAMS)"; \
	else tail -n 20 $$dir/synth/synth.log; echo "gates: FAILED in synthesis"; exit 1; fi
	@$(MAKE) --no-print-directory gates-sim

# The simulation alone, on the netlist of the last make gates
gates-sim:
	@dir=$(GATES_DIR); netlist=$$dir/synth/$(TOP).v; \
	test -f $$netlist || { echo "gates: no netlist, run make gates"; exit 1; }; \
	rm -rf $$dir/test $$dir/reset; mkdir -p $$dir/test $$dir/reset; \
	sed -e 's/^module $(TOP)(/module $(TOP) #(parameter CORES = $(GATES_CORES), parameter L2TLB_ENTRIES = $(GATES_L2TLB_ENTRIES), parameter WALKERS = $(GATES_WALKERS)) (/' \
	  $$netlist >$$dir/$(TOP)_gates.v; \
	test "$$(grep -c '^module $(TOP) #(parameter CORES = ' $$dir/$(TOP)_gates.v)" -eq 1 \
	  || { echo "gates: could not find the module header of $(TOP) in the netlist"; exit 1; }; \
	{ printf '%s\n' $(GATES_CELL_MODELS) $$dir/$(TOP)_gates.v; grep -v '^-f rtl/' dv/tb/tb.f; } >$$dir/test/tb.f; \
	{ printf '%s\n' +incdir+rtl/include $(GATES_CELL_MODELS) $$dir/$(TOP)_gates.v; cat $(MACRO_MODELS); echo dv/gates/tb_gates_reset.sv; } >$$dir/reset/tb.f; \
	test_line=$$(awk -v name=$(GATES_TEST) '$$1 == name' dv/tests/cases/regress.list); \
	test -n "$$test_line" || { echo "gates: $(GATES_TEST) is not in the regression list"; exit 1; }; \
	read -r _ _ test_top test_seed test_args <<<"$$test_line"; \
	run='$(GATES_RUN)'; run=$${run//\{files\}/$$dir/test/tb.f}; run=$${run//\{top\}/$$test_top}; run=$${run//\{seed\}/$$test_seed}; \
	echo "$$run $$test_args $(GATES_DEFINES)" >$$dir/test/command; \
	status=0; \
	if $$run $$test_args $(GATES_DEFINES) >$$dir/test/sim.log 2>&1 && grep -q '^PASS' $$dir/test/sim.log; \
	then echo "gates $(GATES_TEST): $$(grep '^PASS' $$dir/test/sim.log | head -n 1)"; \
	else tail -n 20 $$dir/test/sim.log; echo "gates $(GATES_TEST): FAILED, see $$dir/test/sim.log"; status=1; fi; \
	run='$(GATES_RUN_X)'; run=$${run//\{files\}/$$dir/reset/tb.f}; run=$${run//\{top\}/tb_gates_reset}; run=$${run//\{seed\}/$(GATES_SEED)}; \
	echo "$$run +define+GATES_CORES=$(GATES_CORES)" >$$dir/reset/command; \
	if $$run +define+GATES_CORES=$(GATES_CORES) >$$dir/reset/sim.log 2>&1 && grep -q '^PASS' $$dir/reset/sim.log; \
	then echo "gates reset: $$(grep '^PASS' $$dir/reset/sim.log | head -n 1)"; \
	else tail -n 20 $$dir/reset/sim.log; echo "gates reset: FAILED, see $$dir/reset/sim.log"; status=1; fi; \
	exit $$status

# Protocol models, outside CI. The message model runs a second time at two
# cores with its walker, A/D, one-retrier and progress checks on, which three
# cores cannot fit, and a third time at two cores with SUSPEND and RESUME.
# The walker pool model runs three times more, with one walker and two
# entries a core for transactional leaders, with two partitions and shorter
# walks, and with two cores of two entries in two partitions for the
# allocation rules.
model: $(patsubst $(MODEL_DIR)/%.m,model.%,$(MODELS)) model.skh_msg_walker model.skh_msg_suspend model.skh_walk_leader \
  model.skh_walk_parts model.skh_walk_alloc
	@test -n "$(MODELS)" || { echo "model: no models in $(MODEL_DIR)"; exit 1; }

$(BUILD)/model/skh_msg_walker.m: $(MODEL_DIR)/skh_msg.m
	@mkdir -p $(@D)
	@sed -e 's/^  CORES: 3;/  CORES: 2;/' -e 's/^  WALKER: false;/  WALKER: true;/' \
	  -e 's/^  PROGRESS: false;/  PROGRESS: true;/' -e 's/^  RETRIER_CHECK: false;/  RETRIER_CHECK: true;/' $< >$@
	@grep -q '^  WALKER: true;' $@ && grep -q '^  CORES: 2;' $@ && grep -q '^  PROGRESS: true;' $@ \
	  && grep -q '^  RETRIER_CHECK: true;' $@ && grep -q '^  AD_UPDATE: true;' $@ \
	  || { echo "model: could not set the walker run's constants"; exit 1; }

model.skh_msg_walker: $(BUILD)/model/skh_msg_walker.m

$(BUILD)/model/skh_msg_suspend.m: $(MODEL_DIR)/skh_msg.m
	@mkdir -p $(@D)
	@sed -e 's/^  CORES: 3;/  CORES: 2;/' -e 's/^  SUSPEND: false;/  SUSPEND: true;/' $< >$@
	@grep -q '^  CORES: 2;' $@ && grep -q '^  SUSPEND: true;' $@ \
	  || { echo "model: could not set the suspend run's constants"; exit 1; }

model.skh_msg_suspend: $(BUILD)/model/skh_msg_suspend.m

$(BUILD)/model/skh_walk_leader.m: $(MODEL_DIR)/skh_walk.m
	@mkdir -p $(@D)
	@sed -e 's/^  CORES: 3;/  CORES: 2;/' -e 's/^  WALKERS: 2;/  WALKERS: 1;/' -e 's/^  ENTRIES: 1;/  ENTRIES: 2;/' $< >$@
	@grep -q '^  CORES: 2;' $@ && grep -q '^  WALKERS: 1;' $@ && grep -q '^  ENTRIES: 2;' $@ \
	  && grep -q '^  FOLLOWERS: true;' $@ && grep -q '^  PROGRESS: true;' $@ \
	  || { echo "model: could not set the leader run's constants"; exit 1; }

model.skh_walk_leader: $(BUILD)/model/skh_walk_leader.m

$(BUILD)/model/skh_walk_parts.m: $(MODEL_DIR)/skh_walk.m
	@mkdir -p $(@D)
	@sed -e 's/^  PARTS: 1;/  PARTS: 2;/' -e 's/^  CORE_QUOTA_MIN: 0;/  CORE_QUOTA_MIN: 1;/' -e 's/^  LEVELS: 2;/  LEVELS: 1;/' \
	  -e 's/^  FOLLOWERS: true;/  FOLLOWERS: false;/' -e 's/^  AD_UPDATE: true;/  AD_UPDATE: false;/' $< >$@
	@grep -q '^  PARTS: 2;' $@ && grep -q '^  CORE_QUOTA_MIN: 1;' $@ && grep -q '^  LEVELS: 1;' $@ \
	  && grep -q '^  FOLLOWERS: false;' $@ && grep -q '^  AD_UPDATE: false;' $@ && grep -q '^  PROGRESS: true;' $@ \
	  || { echo "model: could not set the partition run's constants"; exit 1; }

model.skh_walk_parts: $(BUILD)/model/skh_walk_parts.m

$(BUILD)/model/skh_walk_alloc.m: $(MODEL_DIR)/skh_walk.m
	@mkdir -p $(@D)
	@sed -e 's/^  CORES: 3;/  CORES: 2;/' -e 's/^  ENTRIES: 1;/  ENTRIES: 2;/' -e 's/^  PARTS: 1;/  PARTS: 2;/' \
	  -e 's/^  CONTEXTS: 2;/  CONTEXTS: 1;/' -e 's/^  LEVELS: 2;/  LEVELS: 1;/' -e 's/^  FOLLOWERS: true;/  FOLLOWERS: false;/' \
	  -e 's/^  AD_UPDATE: true;/  AD_UPDATE: false;/' -e 's/^  PTE_CHANGES: true;/  PTE_CHANGES: false;/' $< >$@
	@grep -q '^  CORES: 2;' $@ && grep -q '^  ENTRIES: 2;' $@ && grep -q '^  WALKERS: 2;' $@ && grep -q '^  PARTS: 2;' $@ \
	  && grep -q '^  CONTEXTS: 1;' $@ && grep -q '^  LEVELS: 1;' $@ && grep -q '^  FOLLOWERS: false;' $@ \
	  && grep -q '^  AD_UPDATE: false;' $@ && grep -q '^  PTE_CHANGES: false;' $@ && grep -q '^  CORE_QUOTA_MIN: 0;' $@ \
	  && grep -q '^  PROGRESS: true;' $@ \
	  || { echo "model: could not set the allocation run's constants"; exit 1; }

model.skh_walk_alloc: $(BUILD)/model/skh_walk_alloc.m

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
