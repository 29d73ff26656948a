# Lumut-SCL build, lint, test and elaboration

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

TOPS := lmt_dl lmt_ul
# parameters of both tops in make synth
TOP_PARAMS := IHP_MACRO 1
BUILD := build

LINT_VERILATOR := $(addprefix lint-verilator-,$(TOPS))
LINT_SLANG := $(addprefix lint-slang-,$(TOPS))
ELAB := $(addprefix elab-,$(TOPS))
SYNTH := $(addprefix synth-,$(TOPS))
# the longest proof first, so that make -j runs the others beside it
FORMAL_FIRST := path_mgr
FORMAL := $(addprefix formal-,$(FORMAL_FIRST) $(filter-out $(FORMAL_FIRST),$(basename $(notdir $(wildcard formal/*.sby)))))
# one proof of a mutant table row per .eqy, .ys or .sby file in formal/mutants
# (M17.free.eqy is a check of the M17 target)
MUTANT_PROOFS := $(addprefix mutant-proofs-,$(sort $(basename $(basename $(notdir $(wildcard formal/mutants/M*.eqy formal/mutants/M*.ys formal/mutants/M*.sby))))))

include syn/pnr/builds.mk
PNR_BUDGETS := syn/pnr/budgets
PNR := $(addprefix pnr-,$(PNR_BUILDS))
BUDGET_SOURCES := $(sort $(foreach build,$(PNR_BUILDS),$($(build)_BUDGET_FROM)))
GL_RESET := $(addprefix gl-reset-,$(filter-out $(GL_RESET_NONE),$(PNR_BUILDS)))

# pytest-xdist workers; JOBS=0 runs in one process
JOBS ?= auto

# Verilator's make picks up OBJCACHE. With ccache the Verilator runtime is
# compiled once, and a mutant copy recompiles only the files its change touches.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR := $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_NOHASHDIR := 1
export CCACHE_MAXSIZE := 4G
endif

# Every testbench builds under a file lock, so any case can run on any worker.
# Workers take one case at a time, one case of every testbench first and then
# the longest (dv/conftest.py).
PYTEST := $(PYTHON) -m pytest
PYTEST_ARGS ?= -n $(JOBS) --dist load --maxschedchunk 1 -rfEsxX -p no:cacheprovider

# run_pytest name, paths, extra arguments
# pytest exits with 5 when it collects nothing, which must never pass.
define run_pytest
	@mkdir -p $(BUILD)/pytest
	@status=0; \
	$(PYTEST) $(PYTEST_ARGS) --junitxml=$(BUILD)/pytest/$(1).xml $(3) $(2) || status=$$?; \
	if [ $$status -eq 5 ]; then \
	  echo "make $(1): FAILED, pytest collected no tests under $(2)"; \
	  exit 1; \
	fi; \
	exit $$status
endef

.PHONY: all format lint lint-tables elab test test-model test-unit test-top perf perf-sweep coverage coverage-report bler soak sweep mutants mutant-proofs planted clean
.PHONY: synth synth-unit formal $(MUTANT_PROOFS) $(LINT_VERILATOR) $(LINT_SLANG) $(ELAB) $(SYNTH) $(FORMAL)
.PHONY: pnr pnr-report $(PNR) $(addprefix pnr-recheck-,$(PNR_BUILDS)) $(addprefix pnr-budgets-,$(BUDGET_SOURCES)) $(addprefix pnr-synth-,$(PNR_BUILDS) $(PNR_WIRING)) gl-reset gl-top $(GL_RESET) $(GL_RESET_TOPS) $(GL_TOP)

all: lint test elab

# lint
lint: lint-tables $(LINT_VERILATOR) $(LINT_SLANG)

# the committed constant tables must be what their generator writes
lint-tables:
	$(PYTHON) rtl/gen/gen_tables.py --check

# A top's bound checkers, when it has a list of them, are linted with it as
# they are simulated with it.
chk_list = $(if $(wildcard rtl/chk/$(1)_chk.f),-f rtl/chk/$(1)_chk.f)

$(LINT_VERILATOR): lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --assert --top-module $* -f rtl/$*.f $(call chk_list,$*) syn/verilator_waivers.vlt

# slang reads the same lists as a second front end, with its default and
# extra warnings as errors, less those in syn/slang_waivers.f.
$(LINT_SLANG): lint-slang-%:
	$(SLANG) -q -f rtl/$*.f $(call chk_list,$*) --top $* -Wextra -Werror -f syn/slang_waivers.f --error-limit 0

# Verible with two-space indents for ports and parameters
VERIBLE_FLAGS := --port_declarations_indentation=indent --formal_parameters_indentation=indent \
  --named_parameter_indentation=indent --named_port_indentation=indent

format:
	verible-verilog-format $(VERIBLE_FLAGS) --inplace rtl/*.sv rtl/chk/*.sv

# elab
# Assertions live in bound checkers that read_slang cannot lower, so they are
# left out here and checked by Verilator instead.
elab: $(ELAB)

$(ELAB): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "yosys: elaborating $* (log in $(BUILD)/elab/$*.log)"
	@status=0; \
	TMPDIR=/tmp $(YOSYS) -l $(BUILD)/elab/$*.log \
	  -p "read_slang --ignore-assertions -f rtl/$*.f --top $*; hierarchy -check -top $*; script syn/elab.ys" \
	  > /dev/null || status=$$?; \
	if [ $$status -ne 0 ]; then \
	  tail -n 40 $(BUILD)/elab/$*.log; \
	  echo "make elab-$*: FAILED"; \
	  exit $$status; \
	fi; \
	grep -A24 "Printing statistics" $(BUILD)/elab/$*.log | grep -E "^ +[0-9]+ (cells|memories|memory bits)$$" || true

# synth
# The stock OpenROAD flow synthesizes each top at full size with the SRAM
# macros, and OpenROAD buffers the netlist without placement and times it
# at the slow corner. It runs outside CI and needs FLOW_HOME (the flow's
# folder) and PDK_ROOT (a folder holding ihp-sg13g2). Each top writes only
# under build/synth/<top>, so make -j2 synth runs both side by side, each
# with at most SYNTH_CORES threads. Each top's report is printed at its end
# and kept in build/synth/<top>/report.txt, and make -O keeps the two logs
# apart at the cost of showing nothing until a top is done.
#
# make synth-unit UNIT=lmt_pm_unit runs the same steps on one unit of the
# core under build/synth-unit/<unit>. UNIT_FLIST and UNIT_PARAMS give
# another file list or parameters, for example UNIT_FLIST=rtl/lmt_dl.f
# UNIT=lmt_llr_buffer UNIT_PARAMS='IHP_MACRO 1'.
SYNTH_CORES ?= 3
UNIT ?=
UNIT_FLIST ?= rtl/lmt_core.f
UNIT_PARAMS ?=
OPENROAD ?= openroad
SYNTH_LEFS = $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_tech.lef \
  $(FLOW_HOME)/platforms/ihp-sg13g2/lef/sg13g2_stdcell.lef \
  $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lef/RM_IHPSG13_*.lef)
SLOW_LIBS = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_slow_1p08V_125C.lib)
# the flow's fast corner, whose SRAM macro files are characterized at -55 C
FAST_LIBS = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_fast_1p32V_m40C.lib \
  $(wildcard $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/RM_IHPSG13_*_fast_1p32V_m55C.lib)

# The flow's make runs with -j1 of its own. Its rule for 1_2_yosys.v and
# 1_2_yosys.sdc names two targets without grouping them, so under a parallel
# make -j2 synth the second target ran the whole synthesis again after the
# first had finished.
#
# run_synth target, top module, folder, file list, top parameters
# Yosys sizes its thread pool to the machine unless YOSYS_MAX_THREADS caps
# it, and the flow's synthesis step does not read NUM_CORES.
define run_synth
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "make $(1): FAILED, FLOW_HOME does not point at the OpenROAD flow"; exit 1; fi
	@if [ -z "$(PDK_ROOT)" ] || [ ! -d "$(PDK_ROOT)/ihp-sg13g2" ]; then \
	  echo "make $(1): FAILED, PDK_ROOT holds no ihp-sg13g2"; exit 1; fi
	rm -rf $(3)
	mkdir -p $(3)/sta
	TMPDIR=/tmp YOSYS_MAX_THREADS=$(SYNTH_CORES) $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk LMT_TOP=$(2) LMT_ROOT=$(CURDIR) \
	  LMT_FLIST=$(4) LMT_PARAMS='$(5)' \
	  WORK_HOME=$(CURDIR)/$(3) NUM_CORES=$(SYNTH_CORES) synth
	@echo "openroad: buffering and slow-corner timing of $(2) (log in $(3)/sta/sta.log)"
	@LMT_TOP=$(2) STA_NETLIST=$(3)/results/ihp-sg13g2/$(2)/base/1_2_yosys.v \
	  STA_SDC=syn/constraints.sdc STA_REPORTS=$(3)/sta STA_LIBS="$(SLOW_LIBS)" STA_LEFS="$(SYNTH_LEFS)" \
	  $(OPENROAD) -no_init -exit syn/sta_synth.tcl > $(3)/sta/sta.log 2>&1 || { \
	  tail -n 20 $(3)/sta/sta.log; echo "make $(1): FAILED, OpenROAD stopped (log in $(3)/sta/sta.log)"; exit 1; }
	$(PYTHON) syn/synth_report.py --top $(2) $(3) > $(3)/report.txt
	@cat $(3)/report.txt
endef

synth: $(SYNTH)

$(SYNTH): synth-%:
	$(call run_synth,synth-$*,$*,$(BUILD)/synth/$*,rtl/$*.f,$(TOP_PARAMS))

synth-unit:
	@if [ -z "$(UNIT)" ]; then echo "make synth-unit: FAILED, UNIT names no module"; exit 1; fi
	$(call run_synth,synth-unit,$(UNIT),$(BUILD)/synth-unit/$(UNIT),$(UNIT_FLIST),$(UNIT_PARAMS))

# pnr
# Each build of syn/pnr/builds.mk runs the stock OpenROAD flow from synthesis
# to the final report in its own folder, with the layout settings of
# syn/pnr/config.mk on top of syn/config.mk. It runs outside CI, and
# make -j2 pnr runs two builds side by side.
PNR_CORES ?= 2

pnr: $(PNR)
	$(PYTHON) syn/pnr/pnr_report.py $(addprefix $(BUILD)/pnr/,$(PNR_BUILDS))

# the summary of the builds already run
pnr-report:
	$(PYTHON) syn/pnr/pnr_report.py $(wildcard $(addprefix $(BUILD)/pnr/,$(PNR_BUILDS)))

# pnr_flow build, flow target
define pnr_flow
	@if [ -z "$(FLOW_HOME)" ] || [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "make $@: FAILED, FLOW_HOME does not point at the OpenROAD flow"; exit 1; fi
	@if [ -z "$(PDK_ROOT)" ] || [ ! -d "$(PDK_ROOT)/ihp-sg13g2" ]; then \
	  echo "make $@: FAILED, PDK_ROOT holds no ihp-sg13g2"; exit 1; fi
	@if [ "$(2)" != synth ] && [ -n "$($(1)_BUDGET_FROM)" ] && [ ! -f $(PNR_BUDGETS)/$(1).sdc ]; then \
	  echo "make $@: FAILED, no port budget, run make pnr-budgets-$($(1)_BUDGET_FROM) first"; exit 1; fi
	rm -rf $(BUILD)/pnr/$(1)
	mkdir -p $(BUILD)/pnr/$(1)
	@echo "$($(1)_TOP) $($(1)_FLIST) $($(1)_PARAMS)" > $(BUILD)/pnr/$(1)/build.txt
	@echo "make $@: flow log in $(BUILD)/pnr/$(1)/flow.log"
	@start=$$(date +%s); status=0; \
	TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk LMT_ROOT=$(CURDIR) \
	  LMT_TOP=$($(1)_TOP) LMT_FLIST=$($(1)_FLIST) LMT_PARAMS="$($(1)_PARAMS)" $($(1)_LAYOUT) \
	  LMT_PORT_BUDGET=$(if $($(1)_BUDGET_FROM),$(if $(filter synth,$(2)),$(wildcard $(CURDIR)/$(PNR_BUDGETS)/$(1).sdc),$(CURDIR)/$(PNR_BUDGETS)/$(1).sdc)) \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$(1) NUM_CORES=$(PNR_CORES) $(2) \
	  > $(BUILD)/pnr/$(1)/flow.log 2>&1 || status=$$?; \
	echo $$(( $$(date +%s) - start )) > $(BUILD)/pnr/$(1)/wall_seconds; \
	if [ $$status -ne 0 ]; then tail -n 30 $(BUILD)/pnr/$(1)/flow.log; echo "make $@: FAILED in the flow"; exit $$status; fi
endef

$(PNR): pnr-%:
	$(call pnr_flow,$*,finish)
	$(PYTHON) syn/pnr/pnr_report.py $(BUILD)/pnr/$*

# The final checks again on a routed build, with this revision's constraints
# and port budget (for example after a budget or the reset timing changed)
$(addprefix pnr-recheck-,$(PNR_BUILDS)): pnr-recheck-%:
	@results=$(BUILD)/pnr/$*/results/ihp-sg13g2/$($*_TOP)/base; \
	if [ ! -f $$results/6_final.odb ] || [ ! -f $$results/6_final.spef ]; then \
	  echo "make $@: FAILED, no routed database, run make pnr-$* first"; exit 1; fi
	@status=0; \
	TMPDIR=/tmp $(MAKE) -j1 --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk LMT_ROOT=$(CURDIR) \
	  LMT_TOP=$($*_TOP) LMT_FLIST=$($*_FLIST) LMT_PARAMS="$($*_PARAMS)" $($*_LAYOUT) \
	  LMT_PORT_BUDGET=$(if $($*_BUDGET_FROM),$(CURDIR)/$(PNR_BUDGETS)/$*.sdc) \
	  WORK_HOME=$(CURDIR)/$(BUILD)/pnr/$* NUM_CORES=$(PNR_CORES) \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr/recheck.tcl RUN_LOG_NAME_STEM=6_recheck run \
	  > $(BUILD)/pnr/$*/recheck.log 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then tail -n 30 $(BUILD)/pnr/$*/recheck.log; echo "make $@: FAILED in OpenROAD"; exit $$status; fi
	$(PYTHON) syn/pnr/pnr_report.py $(BUILD)/pnr/$*

# Port budgets of the builds that name a source in <build>_BUDGET_FROM. A top
# as the source gives its make synth netlist and constraints, a build gives
# its make pnr-synth netlist and its own budget, if it has one. One run times
# that netlist at the slow and the fast corner and writes the budget of every
# build of that source into $(PNR_BUDGETS), where they are committed,
# so that make pnr needs no make synth first. They must be written again after
# a change to the RTL of a unit that has a budget or of a unit beside it.
# <build>_BUDGET_PATH, a glob on the instance path, picks the instances of a
# module that the build stands for, where the top has others of the same module.
budget_builds = $(foreach build,$(PNR_BUILDS),$(if $(filter $(1),$($(build)_BUDGET_FROM)),$(build) $($(build)_TOP) $(or $($(build)_BUDGET_PATH),*)))
budget_netlist = $(if $(filter $(TOPS),$(1)),$(BUILD)/synth/$(1)/results/ihp-sg13g2/$(1)/base/1_2_yosys.v,$(BUILD)/pnr/$(1)/results/ihp-sg13g2/$($(1)_TOP)/base/1_2_yosys.v)
budget_top = $(if $(filter $(TOPS),$(1)),$(1),$($(1)_TOP))
budget_own = $(if $($(1)_BUDGET_FROM),$(CURDIR)/$(PNR_BUDGETS)/$(1).sdc)

$(addprefix pnr-budgets-,$(BUDGET_SOURCES)): pnr-budgets-%:
	@netlist=$(call budget_netlist,$*); \
	if [ ! -f $$netlist ]; then echo "make $@: FAILED, no netlist $$netlist"; exit 1; fi
	@if [ -n "$(call budget_own,$*)" ] && [ ! -f "$(call budget_own,$*)" ]; then \
	  echo "make $@: FAILED, $* has no port budget of its own, run make pnr-budgets-$($*_BUDGET_FROM) first"; exit 1; fi
	mkdir -p $(BUILD)/pnr/budgets $(PNR_BUDGETS)
	@echo "openroad: port budgets from $* (log in $(BUILD)/pnr/budgets/$*.log)"
	@LMT_TOP=$(call budget_top,$*) STA_NETLIST=$(call budget_netlist,$*) STA_SDC=syn/constraints.sdc \
	  LMT_PORT_BUDGET=$(call budget_own,$*) BUDGETS="$(call budget_builds,$*)" BUDGET_DIR=$(PNR_BUDGETS) BUDGET_TARGET=$@ \
	  STA_SLOW_LIBS="$(SLOW_LIBS)" STA_FAST_LIBS="$(FAST_LIBS)" STA_LEFS="$(SYNTH_LEFS)" \
	  $(OPENROAD) -no_init -exit syn/pnr/budget.tcl > $(BUILD)/pnr/budgets/$*.log 2>&1 || { \
	  tail -n 20 $(BUILD)/pnr/budgets/$*.log; echo "make $@: FAILED, OpenROAD stopped"; exit 1; }
	@grep "^budget:" $(BUILD)/pnr/budgets/$*.log

# synthesis alone, for the gate-level checks of a build not yet routed; it
# takes the port budget when there is one, and runs without it otherwise
$(addprefix pnr-synth-,$(PNR_BUILDS) $(PNR_WIRING)): pnr-synth-%:
	$(call pnr_flow,$*,synth)

# gate-level
# Netlists simulate in Icarus on the PDK's cell models without timing
# (-gno-specify), with our own models of the SRAM macros. gl-reset starts
# every build's netlist from X, holds reset and checks that every control
# output is known through 16 cycles after it. It takes the routed netlist,
# or the synthesized one when the build has not been routed, and says which.
GL_CELLS = $(addprefix $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/,sg13g2_stdcell.v sg13g2_udp.v)
GL_MACROS = $(wildcard dv/macro_models/*.sv)

gl-reset: $(GL_RESET)

$(GL_RESET): gl-reset-%:
	@results=$(BUILD)/pnr/$*/results/ihp-sg13g2/$($*_TOP)/base; \
	netlist=$$results/6_final.v; \
	if [ ! -f $$netlist ]; then netlist=$$results/1_2_yosys.v; fi; \
	if [ ! -f $$netlist ]; then echo "make gl-reset-$*: FAILED, no netlist, run make pnr-$* first"; exit 1; fi; \
	echo "make gl-reset-$*: $$netlist"; \
	$(PYTHON) dv/gl/reset_from_x.py --top $($*_TOP) --netlist $$netlist --cells $(GL_CELLS) \
	  --macros $(GL_MACROS) --out $(BUILD)/gl/reset_$*

# The whole tops start from X on the netlists that make synth writes. Icarus
# takes about 10 kB a cell to compile a netlist and 3.5 kB a cell to run it,
# 13 GB and 5 GB for the 1.4 million cells of the two-core lmt_dl, so run
# them one at a time.
GL_RESET_TOPS := $(addprefix gl-reset-,$(TOPS))

$(GL_RESET_TOPS): gl-reset-%:
	@netlist=$(BUILD)/synth/$*/results/ihp-sg13g2/$*/base/1_2_yosys.v; \
	if [ ! -f $$netlist ]; then echo "make gl-reset-$*: FAILED, no netlist, run make synth-$* first"; exit 1; fi; \
	echo "make gl-reset-$*: $$netlist"; \
	$(PYTHON) dv/gl/reset_from_x.py --top $* --netlist $$netlist --cells $(GL_CELLS) \
	  --macros $(GL_MACROS) --out $(BUILD)/gl/reset_$*

# gl-top runs top-level cases on the netlist of each whole top, by default
# the one that make synth-<top> writes, and GL_TOP_NETLIST_<top> names
# another. lmt_dl runs a short L = 8 search of the downlink tests. lmt_ul
# runs two N = 1024 jobs at L = 8 (dv/gl/top_ul_job.py), the firmware example
# with the coded-bit interleaver and a target job without it, in one Icarus
# compile and run. Each netlist takes gigabytes in Icarus (see gl-reset
# above), so gl-top runs the two tops one after the other, and it fails when
# either fails.
GL_TOP := $(addprefix gl-top-,$(TOPS))
GL_TOP_NETLIST_lmt_dl ?= $(BUILD)/synth/lmt_dl/results/ihp-sg13g2/lmt_dl/base/1_2_yosys.v
GL_TOP_NETLIST_lmt_ul ?= $(BUILD)/synth/lmt_ul/results/ihp-sg13g2/lmt_ul/base/1_2_yosys.v
GL_TOP_CASE_lmt_dl := --module test_dl_search --case low_half_then_bit_zero_list_size_8
GL_TOP_CASE_lmt_ul := --module top_ul_job --case one_job_list_size_8 one_job_without_interleaver

gl-top:
	@status=0; \
	for top in $(TOPS); do $(MAKE) --no-print-directory gl-top-$$top || status=1; done; \
	exit $$status

$(GL_TOP): gl-top-%:
	@if [ ! -f $(GL_TOP_NETLIST_$*) ]; then \
	  echo "make $@: FAILED, no netlist $(GL_TOP_NETLIST_$*), run make synth-$* first"; exit 1; fi
	$(PYTHON) dv/gl/top_test.py --top $* --netlist $(GL_TOP_NETLIST_$*) --cells $(GL_CELLS) \
	  --macros $(GL_MACROS) $(GL_TOP_CASE_$*) --out $(BUILD)/gl/top_$*

# formal
# One SymbiYosys run per file in formal/, each with its own timeout. sby exits
# non-zero on a failure, an error, a timeout or an undecided result.
SBY ?= sby

formal: $(FORMAL)

$(FORMAL): formal-%:
	@mkdir -p $(BUILD)/formal
	rm -rf $(BUILD)/formal/$*
	cd formal && $(SBY) -f -d $(CURDIR)/$(BUILD)/formal/$* $*.sby > /dev/null || status=$$?; \
	grep -h "DONE\|summary: engine" $(CURDIR)/$(BUILD)/formal/$*/logfile.txt; \
	exit $${status:-0}

# tests
test:
	$(call run_pytest,test,dv,-m "not bler and not soak and not sweep and not perf_sweep")

test-model:
	$(call run_pytest,test-model,dv/model,-m "not bler and not sweep")

test-unit:
	$(call run_pytest,test-unit,dv/unit)

test-top:
	$(call run_pytest,test-top,dv/tests,-m "not soak and not perf_sweep")

# targets
perf:
	@mkdir -p $(BUILD)/pytest
	@status=0; \
	$(PYTEST) $(PYTEST_ARGS) --junitxml=$(BUILD)/pytest/perf.xml -rP -m perf dv/tests dv/unit/core || status=$$?; \
	if [ $$status -eq 5 ]; then \
	  echo "make perf: FAILED, measured nothing, no test under dv/tests or dv/unit/core is marked perf"; \
	  exit 1; \
	fi; \
	exit $$status

# perf-sweep: the uplink latency of N = 1,024, L = 8 jobs over K, E, the CRC
# and ilv, one job at a time on an idle engine, outside CI
perf-sweep:
	$(call run_pytest,perf-sweep,dv/tests,-rP -m perf_sweep)

# coverage
# The top-level tests run against coverage builds of both tops, and the report
# merges the data of every case. A failing case still leaves its data, and the
# target fails after the report.
coverage:
	rm -rf $(BUILD)/coverage
	@status=0; \
	LMT_COVERAGE=1 $(MAKE) --no-print-directory test-top || status=$$?; \
	$(MAKE) --no-print-directory coverage-report || status=$$?; \
	exit $$status

# coverage-report reports the data already in build/coverage. CI runs the
# whole suite once with LMT_COVERAGE=1 and reports with
# COVERAGE_JUNIT=build/pytest/test.xml, so the top-level cases are not run a
# second time. Every top-level case of the report must have left its data.
COVERAGE_JUNIT ?= $(BUILD)/pytest/test-top.xml

coverage-report:
	$(PYTHON) dv/tb/coverage_report.py --min 90 --junit $(COVERAGE_JUNIT) $(BUILD)/coverage

# mutants
# Each row of doc/mutants.rst runs against its own copy of the tree under
# build/mutants. MUTANT_UNITS limits the run to the units named.
MUTANT_UNITS ?=
MUTANT_JOBS ?= 6

mutants:
	$(PYTHON) syn/mutants/run.py --jobs $(MUTANT_JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))

# planted
# Each deliberate test bug of syn/planted/bugs.toml runs against its own copy
# of the tree under build/planted, and its test must fail with the check the
# row names. It runs outside CI. PLANTED_IDS limits the run to the rows named.
PLANTED_IDS ?=
PLANTED_JOBS ?= 2

planted:
	$(PYTHON) syn/planted/run.py --jobs $(PLANTED_JOBS) $(if $(PLANTED_IDS),--ids $(PLANTED_IDS))

# mutant proofs
# A survivor of the mutant table with a proof in formal/mutants/ is proved
# equivalent to the RTL on a mutant copy of its module under
# build/mutant-proofs, by eqy (a .eqy file), Yosys SAT on a miter (a .ys file)
# or SymbiYosys (a .sby file). A check beside an eqy proof (M17.free.eqy) must
# find the two builds different. It runs outside CI, and any other result
# fails.
EQY ?= eqy

mutant-proofs: $(MUTANT_PROOFS)

$(MUTANT_PROOFS): mutant-proofs-%:
	$(PYTHON) formal/mutants/prove.py --yosys $(YOSYS) --sby $(SBY) --eqy $(EQY) $*

# soak: long random runs of both tops on fixed seeds, outside CI. SOAK_SEARCHES
# and SOAK_JOBS set the length of each downlink and uplink case.
SOAK_SEARCHES ?= 300
SOAK_JOBS ?= 600

soak: export LMT_SOAK_SEARCHES = $(SOAK_SEARCHES)
soak: export LMT_SOAK_JOBS = $(SOAK_JOBS)
soak:
	$(call run_pytest,soak,dv/tests,-rP -m soak)

# sweep: model checks over every code of a top, outside CI
sweep:
	$(call run_pytest,sweep,dv/model,-rP -m sweep)

# BLER curves and the retry's gain and false alarms: fourteen cases of 10,000
# frames a point, about twelve minutes on two workers, run outside CI.
bler:
	$(call run_pytest,bler,dv/model,-rP -m bler)

clean:
	rm -rf $(BUILD)
	find dv -name __pycache__ -type d -prune -exec rm -rf {} +
