# Tool commands for the simulator, synthesis, the router and the equivalence check

# simulator
SIM := poppy sim
SIM_THREADS ?= 1

# $(call sim_cmd,<sources and lists>,<top>,<seed>,<random-start modules>,<plusargs>,<status file>)
# An empty module list starts every register at X.
sim_cmd = $(SIM) $(1) --top $(2) --seed $(3) --threads $(SIM_THREADS) \
	$(if $(strip $(4)),--two-state=random:$(3) $(addprefix --two-state-module ,$(4))) \
	--status $(6) --status-ended $(5)

# $(call sim_param,<name>=<value>) sets a parameter of the top module
sim_param = -G$(1)

# $(call sim_refused,<status file>) succeeds when the sources did not build
sim_refused = grep -q '^refused' $(1)

# synthesis
SYN := gatesyn
SYN_THREADS ?= $(shell nproc)

# $(call elab_cmd,<file list>,<top>,<macro models>)
# Each macro model is read as a trusted file, and its module stays a black box
# named after the file.
elab_cmd = $(SYN) lint --top $(2) --rules chip --no-latches --threads $(SYN_THREADS) \
	$(foreach model,$(3),--ours $(model) --blackbox $(basename $(notdir $(model)))) -f $(1)

# $(call synth_cmd,<file list>,<top>,<sdc>,<output folder>,<kept modules>,<loop from>,<loop through>,<parameters>,<stages folder>,<named paths>)
# Liberty files and barred cells come from SYNTH_LIBS and SYNTH_DONT_USE.
synth_cmd = $(SYN) tools/synth.tcl $(2) $(1) $(3) $(4) $(SYN_THREADS) "$(SYNTH_LIBS)" \
	"$(SYNTH_DONT_USE)" "$(5)" "$(6)" "$(7)" "$(8)" "$(9)" "$(10)"

# router, run under the stock OpenROAD flow
PNR_EXE := $(shell command -v laypnr)
PNR_CORES ?= $(shell nproc)

# $(call pnr_cmd,<flow config>,<work folder>,<more variables>)
pnr_cmd = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) $(3)

# equivalence check
EQ := eqcheck
EQ_THREADS ?= $(shell nproc)
eq_comma := ,
eq_space := $(eq_comma:,=) $(eq_comma:,=)

# $(call ref_cmd,<file list>,<top>,<reference file>,<parameters>,<macro libraries>)
# The macros are read as library cells, so the check compares them at their
# pins.
ref_cmd = $(SYN) ref --top $(2) -o $(3) --findings $(3).findings --threads $(EQ_THREADS) \
	$(addprefix -G,$(4)) $(addprefix --lib ,$(5)) -f $(1)

# $(call equiv_job,<top>,<job file>,<wall seconds>)
# The job reads in/ref.v, in/net.v and the synthesis stages in/stages, one
# folder below the one it runs in, as the checker requires.
equiv_job = printf '%s\n' \
	"input_paths:" \
	"  - ['in/ref.v', 'in/ref.v.boxes']" \
	"  - ['in/net.v', 'in/ref.v.boxes']" \
	"verilog_design1_top: '$(1)'" \
	"verilog_design2_top: '$(1)'" \
	"liberty_files: [$(subst $(eq_space),$(eq_comma) ,$(strip $(SYNTH_LIBS)))]" \
	"mode: replace" \
	"golden_x: free" \
	"coarse_cells: true" \
	"clock: ['clk']" \
	"hints: ['in/stages']" \
	"budget_wall_s: $(3)" \
	"report_json: report.json" > $(2)

# $(call equiv_cmd,<folder>,<job file>) exits 0 only on a proof
equiv_cmd = cd $(1) && $(EQ) --config $(2)

# $(call sim_define,<name>) defines a macro for the sources
sim_define = +define+$(1)

# A netlist runs on the kit's cell models with their timing paths and checks off.
SIM_NETLIST_OPTS := -nospecify --timescale 1ns/1ps
