# Randers-IQ build, test and implementation targets

BLOCK ?= iq
BUILD ?= full
SEED ?= 1
TEST ?=
PROG ?=
RANDINIT ?= 1
JOBS ?= $(shell nproc)
RUN_TIMEOUT ?= 900

TOP := rq_top

# The fetch front end's RAM macros need their simulation models for lint and
# simulation. Elaboration reads the models too but keeps the macros as black
# boxes.
RAM_MODEL_LIST := dv/ram/models.f
RAM_MODELS := $(shell sed 's|//.*||' $(RAM_MODEL_LIST))
LINT_EXTRA_fe := -f $(RAM_MODEL_LIST)
ELAB_BOXES_fe := $(RAM_MODELS)

# blocks beside Randers-IQ: file list, top, testbench lists and top,
# regression list
OTHER_BLOCKS := lsu fe
RTL_LIST_lsu := rtl/lsu/rq_lsu.f
RTL_TOP_lsu := rq_lsu
TB_LISTS_lsu := -f dv/lsu/checkers.f -f dv/lsu/tb.f
TB_TOP_lsu := tb_lsu
REGRESS_LIST_lsu := dv/lsu/regress.list
# lsu4 runs the load-store unit's testbench with a 4-entry fence queue.
RTL_LIST_lsu4 := $(RTL_LIST_lsu)
RTL_TOP_lsu4 := $(RTL_TOP_lsu)
TB_LISTS_lsu4 = $(TB_LISTS_lsu) $(call sim_param,FENCES=4)
TB_TOP_lsu4 := $(TB_TOP_lsu)
RTL_LIST_fe := rtl/fe/rq_fe.f
RTL_TOP_fe := rq_fe
TB_LISTS_fe := -f $(RAM_MODEL_LIST) -f dv/fe/tb.f -f dv/fe/checkers.f
TB_TOP_fe := tb_fe
REGRESS_LIST_fe := dv/fe/regress.list

RTL_LIST = $(or $(RTL_LIST_$(1)),rtl/rq_$(1).f)
RTL_TOP = $(or $(RTL_TOP_$(1)),$(TOP))
TB_FILES = -f $(call RTL_LIST,$(1)) $(or $(TB_LISTS_$(1)),-f dv/checkers.f -f dv/tb.f)
TB_TOP = $(or $(TB_TOP_$(1)),tb)
REGRESS_LIST := $(or $(REGRESS_LIST_$(BLOCK)),dv/tests/regress.list)

# BLOCK=lsu selects the load-store unit and BLOCK=fe the fetch front end, whose
# runs and reports are named after the block where Randers-IQ's name their
# build.
BLOCK_BUILDS := $(if $(filter $(OTHER_BLOCKS),$(BLOCK)),$(BLOCK),full split)

# Runs of the fetch front end listed here, each with its reason after a #,
# are known to fail. Such a run that fails is reported with its reason and not
# counted, and one that passes counts as passed.
KNOWN_LIST := $(if $(filter fe,$(BLOCK)),dv/fe/known.list)

TEST_DIR := build/test
PROG_DIR := build/progs
LINT_WAIVERS := dv/lint/waivers.vlt

# unit testbenches: name, file list, top, modules started at random
# A unit testbench passes with "TEST <top> PASS" in its log.
UNITS := fl fl16 iqsel iqsel_split fwd ram fe_tage fe_btb
UNIT_LIST_fl := dv/unit/fl.f
UNIT_TOP_fl := tb_fl
UNIT_DUT_fl := rq_fl
UNIT_LIST_fl16 := dv/unit/fl.f
UNIT_TOP_fl16 := tb_fl
UNIT_DUT_fl16 := rq_fl
UNIT_PARAMS_fl16 := NUM_PREGS=16 TAG_W=4 RESET_FREE_LAST=12
UNIT_LIST_iqsel := dv/unit/iqsel.f
UNIT_TOP_iqsel := tb_iqsel
UNIT_DUT_iqsel := rq_iq rq_sel
UNIT_LIST_iqsel_split := dv/unit/iqsel.f
UNIT_TOP_iqsel_split := tb_iqsel
UNIT_DUT_iqsel_split := rq_iq rq_sel
UNIT_PARAMS_iqsel_split := SPLIT=1
UNIT_LIST_fwd := dv/lsu/unit/fwd.f
UNIT_TOP_fwd := tb_fwd
UNIT_DUT_fwd := rq_lsu_fwd
UNIT_LIST_ram := dv/ram/ram.f
UNIT_TOP_ram := tb_ram
UNIT_DUT_ram := rq_ram_sp
UNIT_LIST_fe_tage := dv/fe/unit/tage.f
UNIT_TOP_fe_tage := tb_tage
UNIT_DUT_fe_tage := rq_fe_tage rq_fe_tage_table rq_ram_sp
UNIT_LIST_fe_btb := dv/fe/unit/btb.f
UNIT_TOP_fe_btb := tb_btb
UNIT_DUT_fe_btb := rq_fe_btb rq_ram_sp

# synthesis settings for the ASAP7 slow corner
SYNTH_BUILD = $(if $(filter $(OTHER_BLOCKS),$(BLOCK)),$(BLOCK),$(BUILD))
SYNTH_SOURCES_lsu := rtl/lsu/*
SYNTH_SOURCES_fe := rtl/fe/* rtl/ram/*
SYNTH_SOURCES = $(or $(SYNTH_SOURCES_$(BLOCK)),rtl/*.v rtl/*.vh rtl/$(BUILD)/*)
# SYNTH_PARAMS sets parameters of the load-store unit or the front end for a
# trial synthesis (FENCES=4), which goes in a folder of its own named after
# them, so the shipped-size reports stay in build/synth/<block>.
SYNTH_PARAMS ?=
synth_space := $(subst ,, )
SYNTH_TAG = $(if $(and $(filter $(OTHER_BLOCKS),$(BLOCK)),$(strip $(SYNTH_PARAMS))),-$(subst $(synth_space),-,$(strip $(SYNTH_PARAMS))))
SYNTH_DIR = build/synth/$(SYNTH_BUILD)$(SYNTH_TAG)
SYNTH_SDC := syn/rq_top.sdc
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_, \
	SEQ_RVT_SS_nldm_220123.lib \
	AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
# The macro libraries come after the cell libraries, because the first one
# read sets the time unit and theirs is in ns.
SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/,fakeram_512x8.lib fakeram_256x64.lib)
SYNTH_LIBS += $(if $(filter fe,$(BLOCK)),$(SYNTH_MACRO_LIBS))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

PNR_DIR := build/pnr

include tools/tools.mk
-include dv/tests/progs.mk

.PHONY: all test unit gls compare lint elab synth pnr equiv mutants mutants-ci progs formal model clean FORCE
.DELETE_ON_ERROR:

all: lint test unit elab

# Simulation runs are named <build>.<test>.<seed>[.<program>] and leave
# <name>.log and <name>.result in build/test.
ifeq ($(TEST),)
RUNS := $(shell awk '!/^[[:space:]]*(\#|$$)/ { n = $$1 "." $$2 "." $$3; if (NF > 3) n = n "." $$4; print n }' $(REGRESS_LIST) 2>/dev/null)
else
RUNS := $(if $(filter $(OTHER_BLOCKS),$(BLOCK)),$(BLOCK),$(BUILD)).$(TEST).$(SEED)$(if $(PROG),.$(PROG))
endif
RUN_PROGS := $(sort $(foreach run,$(RUNS),$(word 4,$(subst ., ,$(run)))))

# $(call run_sim,<name>,<expected test>,<sources>,<top>,<seed>,<random modules>,<plusargs>,<trace>)
define run_sim
	@mkdir -p $(TEST_DIR)
	@log=$(TEST_DIR)/$(1).log; status=$(TEST_DIR)/$(1).status; rm -f $$status; \
	if [ -n "$(8)" ] && [ ! -f "$(8)" ]; then \
		echo "missing program trace $(8)" > $$log; verdict=NOTRACE; rc=-; \
	else \
		timeout $(RUN_TIMEOUT) $(call sim_cmd,$(3),$(4),$(5),$(if $(filter 1,$(RANDINIT)),$(6)),$(7),$$status) > $$log 2>&1; \
		rc=$$?; \
		if [ $$rc -eq 124 ]; then verdict=TIMEOUT; \
		elif [ -f $$status ] && $(call sim_refused,$$status); then verdict=BUILD; \
		elif [ $$rc -eq 0 ] && grep -qw "TEST $(2) PASS" $$log; then verdict=PASS; \
		else verdict=FAIL; fi; \
	fi; \
	echo "$$verdict $(1) exit=$$rc" > $(TEST_DIR)/$(1).result; \
	echo "$$verdict $(1)"
endef

# $(call summarize,<run names>,<known-issue list>)
# Only a FAIL verdict of a listed run is taken as known. A time-out, a build
# error or a missing trace still fails, as does a list that is missing or has
# a line without a reason.
define summarize
	@passed=0; failed=0; list_status=0; known="$(2)"; \
	if [ -n "$$known" ]; then \
		if [ ! -f "$$known" ]; then echo "missing known-issue list $$known"; list_status=1; \
		else \
			unparsed=$$(awk '!/^[[:space:]]*(#|$$)/ && !/^[^[:space:]#]+[[:space:]]+#[[:space:]]*[^[:space:]]/' "$$known"); \
			if [ -n "$$unparsed" ]; then echo "unparsed line in $$known: $$unparsed"; list_status=1; fi; \
		fi; \
	fi; \
	for run in $(1); do \
		reason=""; \
		if [ -f "$$known" ]; then \
			reason=$$(awk -v run=$$run '$$1 == run && $$2 ~ /^#/ { sub(/^[^#]*#[[:space:]]*/, ""); print; exit }' "$$known"); \
		fi; \
		if grep -qs '^PASS ' $(TEST_DIR)/$$run.result; then passed=$$((passed + 1)); \
			if [ -n "$$reason" ]; then echo "known issue now passes: $$run"; fi; \
		elif [ -n "$$reason" ] && grep -qs '^FAIL ' $(TEST_DIR)/$$run.result; then \
			echo "known: $$run ($$reason)"; \
		else failed=$$((failed + 1)); echo "failed: $$run (log $(TEST_DIR)/$$run.log)"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$list_status -eq 0 ]
endef

$(TEST_DIR)/unit.%.result: FORCE
	$(call run_sim,unit.$*,$(UNIT_TOP_$*),-f $(UNIT_LIST_$*) $(foreach param,$(UNIT_PARAMS_$*),$(call sim_param,$(param))),$(UNIT_TOP_$*),$(SEED),$(UNIT_DUT_$*),,)

$(TEST_DIR)/%.result: FORCE
	$(eval fields := $(subst ., ,$*))
	$(eval prog := $(word 4,$(fields)))
	$(call run_sim,$*,$(word 2,$(fields)),$(call TB_FILES,$(word 1,$(fields))),$(call TB_TOP,$(word 1,$(fields))),$(word 3,$(fields)),$(call RTL_TOP,$(word 1,$(fields))),+TEST=$(word 2,$(fields)) $(if $(prog),+PROG=$(prog) +TRACE=$(PROG_DIR)/$(prog).trace),$(if $(prog),$(PROG_DIR)/$(prog).trace))

test:
ifeq ($(strip $(RUNS)),)
	@echo "no runs: $(REGRESS_LIST) is missing or lists none"
	@exit 1
endif
ifneq ($(RUN_PROGS),)
	@$(MAKE) --no-print-directory progs PROGS="$(RUN_PROGS)" || echo "program build failed"
endif
	@rm -f $(foreach run,$(RUNS),$(TEST_DIR)/$(run).result)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach run,$(RUNS),$(TEST_DIR)/$(run).result) || true
	$(call summarize,$(RUNS),$(KNOWN_LIST))

unit:
	@rm -f $(foreach unit,$(UNITS),$(TEST_DIR)/unit.$(unit).result)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach unit,$(UNITS),$(TEST_DIR)/unit.$(unit).result) || true
	$(call summarize,$(addprefix unit.,$(UNITS)))

# Every program in both builds with the same seed. The split build fails the
# comparison when it needs more than COMPARE_LIMIT percent more cycles.
COMPARE_SEED ?= 1
COMPARE_LIMIT ?= 3
COMPARE_RUNS = $(foreach build,full split,$(foreach prog,$(PROGS),$(build).spike_prog.$(COMPARE_SEED).$(prog)))

# BLOCK=fe compares conditional mispredictions per 1,000 instructions of the
# front end with the reference model's predictor of the same geometry
# updated without delay, on the same program. The front end fails when it is
# off by more than COMPARE_FE_PERCENT percent of the model's figure or
# COMPARE_FE_ABS, whichever is larger. The delayed_mpki column is the
# reference predictor looked up and trained in the RTL's own cycles by the
# prediction checker, for reading only.
COMPARE_FE_PERCENT ?= 10
COMPARE_FE_ABS ?= 0.2
COMPARE_FE_RUNS = $(foreach prog,$(PROGS),fe.spike_prog.$(COMPARE_SEED).$(prog))

ifeq ($(BLOCK),fe)
compare:
	@$(MAKE) --no-print-directory progs PROGS="$(PROGS)" || echo "program build failed"
	@rm -f $(foreach run,$(COMPARE_FE_RUNS),$(TEST_DIR)/$(run).result)
	@$(MAKE) --no-print-directory -k -j$(JOBS) BLOCK=fe $(foreach run,$(COMPARE_FE_RUNS),$(TEST_DIR)/$(run).result) || true
	@status=0; \
	printf '%-8s %10s %12s %10s %10s %8s\n' program rtl_mpki delayed_mpki model_mpki diff limit; \
	for prog in $(PROGS); do \
		run=$(TEST_DIR)/fe.spike_prog.$(COMPARE_SEED).$$prog; \
		if ! grep -qs '^PASS ' $$run.result; then \
			echo "$$prog: the run did not pass (log $$run.log)"; status=1; continue; \
		fi; \
		awk -v prog=$$prog -v percent=$(COMPARE_FE_PERCENT) -v absolute=$(COMPARE_FE_ABS) \
			'$$1 == "MEASURE" && $$2 == "cond_mpki_rtl" { rtl = $$3; have_rtl = 1 } \
			$$1 == "MEASURE" && $$2 == "cond_mpki_model" { model = $$3; have_model = 1 } \
			$$1 == "MEASURE" && $$2 == "cond_mpki_delayed" { delayed = $$3; have_delayed = 1 } \
			END { if (!have_rtl || !have_model || !have_delayed) { print prog ": no misprediction figure"; exit 1 } \
				limit = model * percent / 100.0; if (limit < absolute) limit = absolute; \
				diff = rtl - model; if (diff < 0) diff = -diff; \
				printf "%-8s %10.3f %12.3f %10.3f %10.3f %8.3f\n", prog, rtl, delayed, model, rtl - model, limit; \
				if (diff > limit) { print prog ": over the limit"; exit 1 } }' \
			$$run.log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "compare passed"; else echo "compare failed"; fi; \
	exit $$status
else
compare:
	@$(MAKE) --no-print-directory progs PROGS="$(PROGS)" || echo "program build failed"
	@rm -f $(foreach run,$(COMPARE_RUNS),$(TEST_DIR)/$(run).result)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach run,$(COMPARE_RUNS),$(TEST_DIR)/$(run).result) || true
	@status=0; \
	printf '%-8s %8s %8s %8s %8s %8s %8s\n' program full split diff% stall_r5 stall_r6 stall_r7; \
	for prog in $(PROGS); do \
		full=$(TEST_DIR)/full.spike_prog.$(COMPARE_SEED).$$prog; \
		split=$(TEST_DIR)/split.spike_prog.$(COMPARE_SEED).$$prog; \
		if ! grep -qs '^PASS ' $$full.result || ! grep -qs '^PASS ' $$split.result; then \
			echo "$$prog: a run did not pass (logs $$full.log, $$split.log)"; status=1; continue; \
		fi; \
		awk -v prog=$$prog -v limit=$(COMPARE_LIMIT) \
			'FNR == 1 { file++ } \
			$$1 == "MEASURE" && $$2 == "spike_cycles_" prog { cycles[file] = $$3 } \
			file == 2 && $$1 == "MEASURE" && $$2 ~ /^stall_region_r[567]$$/ { stall[substr($$2, 15)] = $$3 } \
			END { if (!(1 in cycles) || !(2 in cycles)) { print prog ": no cycle count"; exit 1 } \
				diff = 100.0 * (cycles[2] - cycles[1]) / cycles[1]; \
				printf "%-8s %8d %8d %8.2f %8d %8d %8d\n", prog, cycles[1], cycles[2], diff, stall[5], stall[6], stall[7]; \
				if (diff > limit) { print prog ": split build over the limit"; exit 1 } }' \
			$$full.log $$split.log || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "compare passed"; else echo "compare failed"; fi; \
	exit $$status
endif

ifeq ($(wildcard dv/tests/progs.mk),)
progs:
	@echo "progs: dv/tests/progs.mk is missing" >&2
	@exit 1
endif

# lint and elaboration of both builds
LINT_SLANG_WAIVERS = $(shell sed -n 's|^// slang \(-Wno-[a-z-]*\).*|\1|p' $(LINT_WAIVERS))

# The lint runs go in parallel, because Verilator alone takes over a minute on
# each Randers-IQ build.
LINT_DIR := build/lint

lint:
	@mkdir -p $(LINT_DIR)
	@for build in $(BLOCK_BUILDS); do \
		case $$build in \
			lsu) files="-f $(RTL_LIST_lsu)"; top=$(RTL_TOP_lsu) ;; \
			fe) files="-f $(RTL_LIST_fe) $(LINT_EXTRA_fe)"; top=$(RTL_TOP_fe) ;; \
			*) files="-f rtl/rq_$$build.f"; top=$(TOP) ;; \
		esac; \
		verilator --lint-only -Wall $$files --top-module $$top $(LINT_WAIVERS) \
			> $(LINT_DIR)/$$build.verilator.log 2>&1 && echo pass >> $(LINT_DIR)/$$build.verilator.log & \
		slang -q $$files --top $$top -Werror $(LINT_SLANG_WAIVERS) \
			> $(LINT_DIR)/$$build.slang.log 2>&1 && echo pass >> $(LINT_DIR)/$$build.slang.log & \
	done; \
	wait; \
	status=0; \
	for log in $(foreach build,$(BLOCK_BUILDS),$(foreach tool,verilator slang,$(LINT_DIR)/$(build).$(tool).log)); do \
		echo "== $$log"; grep -v '^- V' $$log | grep -v '^pass$$' || true; \
		tail -n 1 $$log | grep -qx pass || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "lint passed"; else echo "lint failed"; exit 1; fi

elab:
	@status=0; \
	for build in $(BLOCK_BUILDS); do \
		echo "elab $$build"; \
		case $$build in \
			lsu) list=$(RTL_LIST_lsu); top=$(RTL_TOP_lsu) ;; \
			fe) list=$(RTL_LIST_fe); top=$(RTL_TOP_fe) ;; \
			*) list=rtl/rq_$$build.f; top=$(TOP) ;; \
		esac; \
		$(call elab_cmd,$$list,$$top,$(ELAB_BOXES_$(BLOCK))) || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "elab passed"; else echo "elab failed"; exit 1; fi

# Full-size synthesis. Randers-IQ keeps rq_iq and rq_sel for the loop report.
# The load-store unit keeps its queues and pipes for the reports of its
# M-stage searches: the load's store-queue search, the store's load-queue
# search and the load's load-queue search.
LSU_SEARCH_PATHS := \
	load_search u_ld/* u_fwd/* u_ld/* \
	store_search u_st/* u_lq/* u_lq/* \
	load_order u_ld/* u_lq/* u_lq/* \
	load_address rq_lsu_ld_base* u_ld/* u_ld/* \
	store_address rq_lsu_st_base* u_st/* u_sq/*

# The fetch front end keeps its predictor, queue, fetch and buffer units, for
# the reports of the override (array data to the P0 PC register and to the
# drop of P0's read), the fix (registered backend redirect through the FTQ
# read to the BTB address pins), the early redirect (F3 compare to its
# register), predecode (cache data to the instruction queue), training
# (training registers through TAGE's decision) and the decode port (ready to
# the queue pointers). FE_NAMED_PATHS takes the same four fields per path as
# LSU_SEARCH_PATHS.
FE_KEEP := rq_fe_bpu rq_fe_tage rq_fe_btb rq_fe_ubtb rq_fe_ras rq_fe_ftq rq_fe_ifu rq_fe_ibuf
FE_NAMED_PATHS := \
	override u_tage/* u_bpu/* u_bpu/rq_bpu_p0_pc_q* \
	override_drop u_tage/* u_bpu/* u_bpu/rq_bpu_p1_valid_q* \
	fix u_bpu/rq_bpu_bk* u_ftq/* u_btb/* \
	early_redirect u_ifu/* u_ifu/* u_ifu/rq_ifu_er_* \
	predecode rq_fe_ic_rsp_data* u_ifu/* u_ibuf/* \
	training u_bpu/* u_tage/* u_bpu/* \
	decode rq_fe_dec_ready u_ibuf/* u_ibuf/*

synth:
	@mkdir -p $(SYNTH_DIR)
ifeq ($(BLOCK),fe)
	@fields=$$(echo '$(FE_NAMED_PATHS)' | wc -w); \
	if [ $$fields -eq 0 ] || [ $$((fields % 4)) -ne 0 ]; then \
		echo "FE_NAMED_PATHS needs name, start, through and end for each path ($$fields fields)"; \
		exit 1; \
	fi
	$(call synth_cmd,$(RTL_LIST_fe),$(RTL_TOP_fe),$(SYNTH_SDC),$(SYNTH_DIR),$(FE_KEEP),,,$(SYNTH_PARAMS),,$(FE_NAMED_PATHS))
else ifeq ($(BLOCK),lsu)
	$(call synth_cmd,$(call RTL_LIST,lsu),rq_lsu,$(SYNTH_SDC),$(SYNTH_DIR),rq_lsu_lq rq_lsu_sq rq_lsu_fwd rq_lsu_ld rq_lsu_st,,,$(SYNTH_PARAMS),,$(LSU_SEARCH_PATHS))
else
	$(call synth_cmd,$(call RTL_LIST,$(BUILD)),$(TOP),$(SYNTH_SDC),$(SYNTH_DIR),rq_iq rq_sel,u_iqsel.u_sel/*,u_iqsel.u_iq/*,)
endif

# Gate-level runs of the build's netlist on the kit's cell models. Every
# register starts at X, and the register-state invariant is left out because a
# netlist has none of the internal names it reads. A netlist newer than the RTL
# is reused. BLOCK=lsu runs the load-store unit's full-size netlist under
# tb_lsu in build/gls-lsu, and BLOCK=fe the front end's under tb_fe in
# build/gls-fe, with the RAM macros' simulation models.
GLS_DIR := $(if $(filter $(OTHER_BLOCKS),$(BLOCK)),build/gls-$(BLOCK),build/gls)
GLS_NETLIST = $(SYNTH_DIR)/$(call RTL_TOP,$(BLOCK)).v
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_FIRST_TEST := $(if $(filter lsu,$(BLOCK)),hit,$(if $(filter fe,$(BLOCK)),stream,chain))
GLS_TESTS = $(or $(TEST),$(GLS_FIRST_TEST) reset_mid)
GLS_RUNS = $(foreach test,$(GLS_TESTS),$(SYNTH_BUILD).$(test).$(SEED))
GLS_TB_LIST := $(if $(filter $(OTHER_BLOCKS),$(BLOCK)),dv/$(BLOCK)/tb.f,dv/tb.f)
GLS_FILES = $(SIM_NETLIST_OPTS) $(call sim_define,RQ_GATE_LEVEL) build/synth/$(1)/$(call RTL_TOP,$(1)).v \
	$(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v -f $(GLS_DIR)/tb.f

$(GLS_NETLIST): $(call RTL_LIST,$(SYNTH_BUILD)) $(wildcard $(SYNTH_SOURCES)) $(SYNTH_SDC)
	@$(MAKE) --no-print-directory synth BUILD=$(BUILD)

# The testbench without the checkers bound into the RTL units. The
# reference models of the load-store unit and the front end read the RTL's
# include folders too, and the front end's netlist needs the macro models.
$(GLS_DIR)/tb.f: $(GLS_TB_LIST)
	@mkdir -p $(GLS_DIR)
	@{ $(if $(filter $(OTHER_BLOCKS),$(BLOCK)),grep '^+incdir+' $(call RTL_LIST,$(BLOCK));) \
		$(if $(filter fe,$(BLOCK)),sed 's|//.*||' $(RAM_MODEL_LIST);) \
		sed '/checkers\.f/d' $(GLS_TB_LIST); } > $@

$(GLS_DIR)/%.result: TEST_DIR := $(GLS_DIR)
$(GLS_DIR)/%.result: $(GLS_DIR)/tb.f FORCE
	$(eval fields := $(subst ., ,$*))
	$(call run_sim,$*,$(word 2,$(fields)),$(call GLS_FILES,$(word 1,$(fields))),$(call TB_TOP,$(word 1,$(fields))),$(word 3,$(fields)),,+TEST=$(word 2,$(fields)),)

gls: TEST_DIR := $(GLS_DIR)
gls: $(GLS_NETLIST)
	@grep -s ' cells' $(SYNTH_DIR)/summary.txt || true
	@rm -f $(foreach run,$(GLS_RUNS),$(GLS_DIR)/$(run).result)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(foreach run,$(GLS_RUNS),$(GLS_DIR)/$(run).result) || true
	$(call summarize,$(GLS_RUNS))

# Layout runs block by block, because the whole design is past 40,000 cells.
# PNR_BLOCKS is in order of run time. rq_iq and rq_sel are laid out together
# in the rq_iqsel wrapper, and PNR_PARAMS_<block> or PNR_PARAMS sets
# parameters (NUM_ENTRIES=32 shrinks the pair).
# BLOCK=lsu lays out the load-store unit whole, as rq_lsu in build/pnr/lsu.
# Its load queue is cut to 8 entries, because the full-size unit is past
# 40,000 cells and with 16 and 16 the layout comes within 500 cells of it.
# BLOCK=fe lays out the front end unit by unit in build/pnr/fe, because with
# all ten RAM macros it synthesizes to 47,117 cells even at its smallest legal
# size. TAGE and the BTB keep their macros at full size, and only the FTQ is
# cut, to 16 entries.
PNR_BLOCK ?=
FE_PNR_BLOCKS := rq_fe_btb rq_fe_ifu rq_fe_bpu rq_fe_ubtb rq_fe_ibuf rq_fe_ras rq_fe_ftq rq_fe_tage
PNR_BLOCKS ?= $(or $(PNR_BLOCK),$(if $(filter lsu,$(BLOCK)),rq_lsu,$(if $(filter fe,$(BLOCK)),$(FE_PNR_BLOCKS),rq_bsy rq_rpl rq_stq rq_ren rq_fl rq_iqsel)))
PNR_PARAMS ?=
PNR_SPLIT_PARAMS = $(if $(filter split,$(BUILD)),SPLIT=1)
PNR_PARAMS_rq_stq ?= $(PNR_SPLIT_PARAMS)
PNR_PARAMS_rq_iqsel ?= $(PNR_SPLIT_PARAMS)
PNR_PARAMS_rq_lsu ?= LQ_ENTRIES=8 SQ_ENTRIES=16 FENCES=8
PNR_PARAMS_rq_fe_ftq ?= FTQ_ENTRIES=16
PNR_WORK = $(PNR_DIR)/$(SYNTH_BUILD)/$*
PNR_SUMMARIES = $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(SYNTH_BUILD)/$(block)/layout.txt)

pnr:
	@rm -f $(PNR_SUMMARIES)
	@for block in $(PNR_BLOCKS); do $(MAKE) --no-print-directory pnr-$$block; done
	@status=0; \
	for summary in $(PNR_SUMMARIES); do \
		if [ -f $$summary ]; then echo "== $$summary"; cat $$summary; \
		else echo "== $$summary missing"; status=1; fi; \
		grep -q '^result PASS' $$summary 2>/dev/null || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "pnr passed"; else echo "pnr failed"; exit 1; fi

# inputs.sha256 records the sources and settings of the run, so a layout can be
# matched to the tree it came from.
# A block passes with every net routed, no router violation and no negative
# setup or hold slack at either corner.
pnr-%:
	@rm -rf $(PNR_WORK)
	@mkdir -p $(PNR_WORK)
	@date +%s > $(PNR_WORK)/start_time
	@cp $(call RTL_LIST,$(SYNTH_BUILD)) $(PNR_WORK)/files.f
	@sha256sum $(SYNTH_SOURCES) $(SYNTH_SDC) syn/config.mk syn/*.tcl tools/* > $(PNR_WORK)/inputs.sha256
	$(call synth_cmd,$(PNR_WORK)/files.f,$*,$(SYNTH_SDC),$(PNR_WORK),,,,$(or $(PNR_PARAMS),$(PNR_PARAMS_$*)),$(abspath $(PNR_WORK)/stages))
	$(call pnr_cmd,syn/config.mk,$(PNR_WORK),DESIGN_NAME=$* SYNTH_NETLIST_FILES=$(abspath $(PNR_WORK)/$*.v)) \
		> $(PNR_WORK)/flow.log 2>&1 || { tail -n 20 $(PNR_WORK)/flow.log; exit 1; }
	$(call pnr_cmd,syn/config.mk,$(PNR_WORK),DESIGN_NAME=$* run RUN_SCRIPT=$(abspath syn/pnr_report.tcl)) \
		> $(PNR_WORK)/report.log 2>&1 || { tail -n 20 $(PNR_WORK)/report.log; exit 1; }
	@summary=$(PNR_WORK)/layout.txt; \
	echo "synthesis $$(head -n 1 $(PNR_WORK)/summary.txt)" >> $$summary; \
	echo "parameters $(or $(PNR_PARAMS),$(PNR_PARAMS_$*),none)" >> $$summary; \
	echo "run_time $$(( $$(date +%s) - $$(cat $(PNR_WORK)/start_time) )) s" >> $$summary; \
	if awk '$$1 == "unrouted_nets" || $$1 == "drc_violations" { if ($$2 != 0) bad = 1 } \
		$$2 ~ /_ws$$/ { if ($$3 < 0) bad = 1 } END { exit bad }' $$summary; \
	then echo "result PASS" >> $$summary; else echo "result FAIL" >> $$summary; fi; \
	cat $$summary

# Equivalence of each routed netlist with its RTL, run in the block's equiv/
# folder against the stages of the same synthesis run
EQUIV_WALL ?= 900
EQUIV_RESULTS = $(foreach block,$(PNR_BLOCKS),$(PNR_DIR)/$(SYNTH_BUILD)/$(block)/equiv/result)

equiv:
	@rm -f $(EQUIV_RESULTS)
	@for block in $(PNR_BLOCKS); do $(MAKE) --no-print-directory equiv-$$block; done
	@status=0; \
	for result in $(EQUIV_RESULTS); do \
		if [ -f $$result ]; then cat $$result; else echo "MISSING $$result"; status=1; fi; \
		grep -qs '^PASS' $$result || status=1; \
	done; \
	if [ $$status -eq 0 ]; then echo "equiv passed"; else echo "equiv failed"; exit 1; fi

equiv-%:
	@rm -rf $(PNR_WORK)/equiv
	@mkdir -p $(PNR_WORK)/equiv/in
	@cp -r $(PNR_WORK)/stages $(PNR_WORK)/equiv/in/stages
	@cp $(PNR_WORK)/results/asap7/$*/base/6_final.v $(PNR_WORK)/equiv/in/net.v
	$(call ref_cmd,$(PNR_WORK)/files.f,$*,$(PNR_WORK)/equiv/in/ref.v,$(or $(PNR_PARAMS),$(PNR_PARAMS_$*)),$(if $(filter fe,$(BLOCK)),$(SYNTH_MACRO_LIBS))) \
		> $(PNR_WORK)/equiv/ref.log 2>&1 || { tail -n 20 $(PNR_WORK)/equiv/ref.log; exit 1; }
	@$(call equiv_job,$*,$(PNR_WORK)/equiv/job.yaml,$(EQUIV_WALL))
	@start=$$(date +%s); \
	( $(call equiv_cmd,$(PNR_WORK)/equiv,job.yaml) ) > $(PNR_WORK)/equiv/equiv.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ]; then verdict=PASS; else verdict=FAIL; fi; \
	echo "$$verdict $* exit=$$rc $$(( $$(date +%s) - start )) s" | tee $(PNR_WORK)/equiv/result

# RTL line and branch coverage under Verilator, with the test plan's cover
# points; the runs are listed in dv/cov/runs.list
.PHONY: coverage
coverage:
	@JOBS=$(JOBS) RUN_TIMEOUT=$(RUN_TIMEOUT) PROG_DIR=$(PROG_DIR) dv/cov/run.sh $(filter lsu fe,$(BLOCK))

# deliberate RTL faults, applied to copies of rtl/ only
mutants:
	@dv/mutants/run.sh all

mutants-ci:
	@dv/mutants/run.sh ci

# formal proofs with sby, one run per <file>.<task> of formal/, two at a time
FORMAL_DIR := build/formal
FORMAL_RUNS ?= fl.avec fl.pool iqsel.order iqsel.firm iqsel.bound iqsel.order_split iqsel.firm_split lsu_fwd.search lsu_fwd.search32 lsu_fwd.corners lsu_lq.valid lsu_lq.viol lsu_drain.order lsu_drain.order4 lsu_retry.bmc lsu_fence.bmc lsu_fence.bound2 fe_ftq.order4 fe_ftq.order8 fe_ftq.corners fe_ibuf.order8 fe_ibuf.order12 fe_ibuf.corners fe_ras.ideal fe_ras.ideal_wide fe_ras.reach fe_progress.fetch fe_progress.fetch_reach fe_progress.train fe_progress.train_reach
FORMAL_TIMEOUT ?= 600

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(foreach run,$(FORMAL_RUNS),$(FORMAL_DIR)/$(run).rc $(FORMAL_DIR)/$(run).log)
	@echo $(FORMAL_RUNS) | tr ' ' '\n' | xargs -P 2 -I RUN sh -c '\
		file=$$(echo RUN | cut -d. -f1); task=$$(echo RUN | cut -d. -f2); \
		cd formal && timeout $(FORMAL_TIMEOUT) sby -f $$file.sby $$task -d ../$(FORMAL_DIR)/RUN \
			> ../$(FORMAL_DIR)/RUN.log 2>&1; echo $$? > ../$(FORMAL_DIR)/RUN.rc'
	@passed=0; failed=0; \
	for run in $(FORMAL_RUNS); do \
		if [ "$$(cat $(FORMAL_DIR)/$$run.rc 2>/dev/null)" = 0 ] && grep -q 'DONE (PASS' $(FORMAL_DIR)/$$run.log; then \
			passed=$$((passed + 1)); verdict=PASS; \
		else failed=$$((failed + 1)); verdict=FAIL; fi; \
		echo "$$verdict $$run ($$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\))$$/\1/p' $(FORMAL_DIR)/$$run.log) s, log $(FORMAL_DIR)/$$run.log)"; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Murphi models of the load-store unit's protocol, outside CI. The model
# checker is a Debian package.
model:
	@command -v rumur >/dev/null 2>&1 || { apt-get update -qq && DEBIAN_FRONTEND=noninteractive apt-get install -y -qq rumur >/dev/null; }
	@model/run.sh

clean:
	rm -rf build

FORCE:
