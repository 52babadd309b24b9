# Layout, equivalence and gate-level simulation commands, included by the Makefile

# Synthesis of one unit for layout, as syn_run with an eleventh argument, the
# folder of stages that the equivalence check takes as hints
syn_run_stages = gatesyn tools/syn.tcl $(1) $(2) $(3) '$(4)' '$(5)' '$(6)' '$(7)' $(8) $(9) $(10)

# The router runs the flow's Makefile in place of OpenROAD. The synthesized
# netlist and SDC are already in the results folder, and -o keeps the flow
# from making them again. Called as $(call pnr_flow,config,work folder,
# results folder,unit,netlist,threads,settings of the config).
PNR_ROUTER = laypnr
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(1) WORK_HOME=$(2) PNR_UNIT=$(4) PNR_NETLIST=$(5) NUM_CORES=$(6) $(7) \
  OPENROAD_EXE=$$(command -v $(PNR_ROUTER)) \
  -o $(3)/1_2_yosys.v -o $(3)/1_2_yosys.sdc

# Equivalence of the routed netlist with the RTL. The reference is written
# from the RTL with the macros as boxes from their Liberty files, called as
# $(call eq_ref,file list,top,parameters,output,macro libraries),
# and eqcheck runs in the folder of the job, whose inputs lie one folder
# below it, called as $(call eq_run,folder,job file).
eq_ref = gatesyn ref --top $(2) $(addprefix -G,$(3)) $(addprefix --lib ,$(5)) -f $(1) -o $(4)
eq_run = cd $(1) && eqcheck --config $(2)

eq_empty :=
eq_space := $(eq_empty) $(eq_empty)
eq_comma := ,
eq_list = [$(subst $(eq_space),$(eq_comma)$(eq_space),$(foreach item,$(1),'$(item)'))]

# Job file, with the folders relative to the job's own, called as
# $(call eq_job,unit,libraries,budget,reset input,x of the RTL as any value).
# A unit named with a reset input is proved from the reset, held low for one
# cycle, so registers that synthesis found constant after it need no partner.
# With the fifth argument set, an x of the reference (a read past the end of
# an array) may take whatever value the netlist gives, and the pass line of
# eqcheck names golden_x.
define eq_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: $(call eq_list,$(2))
mode: replace
golden_x: $(if $(5),dont_care,free)
coarse_cells: true
clock: ['clk']
$(if $(4),reset: {'$(4)': 0})
$(if $(4),reset_cycles: 1)
hints: ['in/stages']
report_json: 'report.json'
log_file: 'proof.log'
budget_wall_s: $(3)
endef

# Simulator for the synthesized netlist with the kit's cell models, with
# specify blocks off. The functional test starts its flops from random values
# drawn from the seed, as make test does, and the reset check from x. The
# two-state mode of make test took more than 7 GB on this netlist.
GATES_RUN = poppy sim -nospecify -f {files} --top {top} --seed {seed} -initreg random:{seed} --build-threads 2
GATES_RUN_X = poppy sim -nospecify -f {files} --top {top} --seed {seed}
