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

# $(call elab_cmd,<file list>,<top>)
elab_cmd = $(SYN) lint --top $(2) --rules chip --no-latches --threads $(SYN_THREADS) -f $(1)

# $(call synth_cmd,<file list>,<top>,<sdc>,<output folder>,<kept modules>,<loop from>,<loop through>,<parameters>)
# Liberty files and barred cells come from SYNTH_LIBS and SYNTH_DONT_USE.
synth_cmd = $(SYN) tools/synth.tcl $(2) $(1) $(3) $(4) $(SYN_THREADS) "$(SYNTH_LIBS)" \
	"$(SYNTH_DONT_USE)" "$(5)" "$(6)" "$(7)" "$(8)"

# router, run under the stock OpenROAD flow
PNR_EXE := $(shell command -v laypnr)

# $(call pnr_cmd,<flow config>,<work folder>,<more variables>)
pnr_cmd = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
	OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(shell nproc) $(3)
