# Jasmine-TG build and check flow. `make help` lists the targets.
# Command lines of the team tools are in tools/tools.mk.

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD := $(ROOT)/build
PYTHON ?= python3
NPROC := $(shell nproc)
TOP := jtg_top

# The RTL: the file list is the single source of what is compiled, in order.
# Its paths are relative to the folder above RTL_DIR (the repository root);
# tools run there. RTL_DIR may name a copy of rtl/ (the mutation flow does).
RTL_DIR ?= rtl
DESIGN_ROOT := $(abspath $(RTL_DIR)/..)
FILELIST := rtl/$(TOP).f
LINT_WAIVERS := rtl/lint.vlt
# simulation models of the register-file macros, for the macro build
MACRO_MODELS := $(sort $(wildcard $(ROOT)/syn/asap7_macros/*.sv))
SDC := $(ROOT)/syn/$(TOP).sdc

# Shipped build configurations, NUM_PORTS_FLOWS_PER_PORT_WINDOW, the default
# first. lint, elab and test all take them from here; a test module's
# PARAMETER_SETS must name one of them. The tested range is NUM_PORTS 2 4 8,
# FLOWS_PER_PORT 64 256 512, WINDOW 32 64 128; this set covers each value.
PARAM_NAMES := NUM_PORTS FLOWS_PER_PORT WINDOW
CONFIGS := 8_512_64 2_64_32 4_256_128 2_512_128 4_64_64 2_256_64 8_512_32 8_512_128
DEFAULT_CONFIG := $(firstword $(CONFIGS))
ELAB_CONFIGS := $(DEFAULT_CONFIG) 2_64_32 4_256_128
# -G words of one configuration
comma := ,
space := $(subst ,, )
gparams = $(join $(addprefix -G,$(addsuffix =,$(PARAM_NAMES))),$(subst _, ,$(1)))

# simulation: seed of every random start, SIM and TESTS narrow `make test`
SEED ?= 1
SIM ?=
TESTS ?=
PYTEST_ARGS ?=
MUTANT_UNITS ?=
# JUnit file of a run of the mutants' tests on MUTANT_SIM, taken as their baseline
MUTANT_BASELINE ?=
# The parameter sets that a module lists in LONG_SETS run only in make
# test-long; LONG= runs them in make test as well
LONG ?= skip

include $(ROOT)/tools/tools.mk

export JTG_CONFIGS := $(CONFIGS)
export JTG_PARAM_NAMES := $(PARAM_NAMES)
export JTG_TOP := $(TOP)
export JTG_SEED := $(SEED)
export RTL_DIR
export JTG_SIMS := $(SIM)
export JTG_TESTS := $(TESTS)
export JTG_LONG := $(LONG)

# with SIM or TESTS only the cocotb cases run, else all of dv/ (model tests too)
PYTEST_PATHS = $(if $(SIM)$(TESTS),$(ROOT)/dv/runner.py,$(ROOT)/dv)
# cases run on TEST_JOBS workers (pytest-xdist); the cases of one build share one
TEST_JOBS ?= $(NPROC)
PYTEST_OPTS = -o cache_dir=$(BUILD)/pytest_cache -rfE -v --show-capture=no \
  -n $(TEST_JOBS) --dist loadgroup
PYTEST = $(PYTHON) -m pytest $(PYTEST_PATHS) $(PYTEST_OPTS)

.PHONY: help lint elab test test-long coverage synth synth-unit synth-sched equiv formal mutants \
  tools clean pnr pnr-synth pnr-layout pnr-report pnr-equiv netlist-test

help:
	@echo "make lint      Verilator -Wall and slang on $(TOP), each configuration"
	@echo "make elab      synthesis lint (no latches, loops, undriven or multiply driven nets)"
	@echo "make test      cocotb tests on both simulators but the long sets (SIM=verilator, TESTS=test_x, SEED=n, LONG= for all)"
	@echo "make test-long the long parameter sets (LONG_SETS of a test module), left out of CI"
	@echo "make coverage  cocotb tests on Verilator with line and user coverage"
	@echo "make synth     synthesis of the default $(TOP), ASAP7 slow corner, 384 MHz"
	@echo "make synth-unit  synthesis of one unit as the top (UNIT=jtg_builder)"
	@echo "make synth-sched  one port's flow scheduler alone, same corner and clock"
	@echo "make equiv     the synthesis netlist proved equal to the RTL"
	@echo "make pnr       layout of one unit, PNR_UNIT=unit (ASAP7, WC and BC corners, 384 MHz)"
	@echo "make pnr-equiv the routed netlist of PNR_UNIT proved equal to the RTL"
	@echo "make netlist-test  the synthesis netlist of $(TOP) at $(PNR_CONFIG), from X, in the simulator"
	@echo "make formal    SymbiYosys proofs in formal/ (table in the output, logs in build/formal/)"
	@echo "make mutants   mutation runs, MUTANT_UNITS=\"unit ..\" (rows in dv/mutants.tsv)"
	@echo "make tools     versions of the tools"
	@echo "configurations ($(PARAM_NAMES)): $(CONFIGS)"

# Each check runs on every configuration, in parallel; the target fails at
# the end if any failed. The macro build (register-file models) is checked
# on one configuration whose deep RAMs map to macros. Logs in build/lint/.
MACRO_CONFIG := 2_512_128
LINT_CHECKS := $(foreach c,$(CONFIGS),verilator-$(c) slang-$(c)) \
  verilator-$(MACRO_CONFIG)-macros slang-$(MACRO_CONFIG)-macros
VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) -f $(FILELIST)
SLANG_LINT = slang -q -Werror --top $(TOP) -f $(FILELIST)
MACRO_WORDS = $(MACRO_MODELS) -DJTG_ASAP7_MACROS
# $(1): check name, $(2): command; writes its log, command and exit status
lint_run = cd $(DESIGN_ROOT); echo '$(strip $(2))' > $(BUILD)/lint/$(1).cmd; \
  if $(2) > $(BUILD)/lint/$(1).log 2>&1; then rc=0; else rc=1; fi; \
  echo "$$rc $$SECONDS" > $(BUILD)/lint/$(1).rc

lint:
	@rm -rf $(BUILD)/lint; mkdir -p $(BUILD)/lint
	@$(MAKE) --no-print-directory -k -j$(NPROC) $(addprefix lint-,$(LINT_CHECKS)) || true
	@failed=0; for c in $(LINT_CHECKS); do \
	  read -r rc took 2> /dev/null < $(BUILD)/lint/$$c.rc || rc=; \
	  if [[ $$rc == 0 ]]; then echo "lint: $$c: ok ($$took s)"; \
	  else echo "lint: $$c: FAILED: $$(cat $(BUILD)/lint/$$c.cmd 2>/dev/null)"; \
	    head -n 60 $(BUILD)/lint/$$c.log 2>/dev/null || true; failed=1; fi; \
	done; exit $$failed

lint-verilator-%-macros:
	@$(call lint_run,verilator-$*-macros,$(VERILATOR_LINT) $(call gparams,$*) $(MACRO_WORDS))
lint-slang-%-macros:
	@$(call lint_run,slang-$*-macros,$(SLANG_LINT) $(call gparams,$*) $(MACRO_WORDS))
lint-verilator-%:
	@$(call lint_run,verilator-$*,$(VERILATOR_LINT) $(call gparams,$*))
lint-slang-%:
	@$(call lint_run,slang-$*,$(SLANG_LINT) $(call gparams,$*))

elab:
	@mkdir -p $(BUILD)/elab; cd $(DESIGN_ROOT); failed=0; \
	$(foreach c,$(ELAB_CONFIGS), \
	  log=$(BUILD)/elab/$(c).log; \
	  if $(call ELAB_CHECK_CMD,$(FILELIST),$(call gparams,$(c))) > $$log 2>&1 \
	    && ! grep -Eq '$(ELAB_FINDING)' $$log; then echo "elab: $(c): ok"; \
	  else echo "elab: $(c): FAILED"; head -n 60 $$log; failed=1; fi;) \
	exit $$failed

# One pytest case a (test module, simulator, parameter set); see dv/runner.py.
test:
	@mkdir -p $(BUILD)/test
	$(PYTEST) --junitxml=$(BUILD)/test/junit.xml $(PYTEST_ARGS)

test-long:
	@mkdir -p $(BUILD)/test
	JTG_LONG=only $(PYTHON) -m pytest $(ROOT)/dv/runner.py $(PYTEST_OPTS) \
	  --junitxml=$(BUILD)/test/junit-long.xml $(PYTEST_ARGS)

# Line, branch and cover-property coverage of the cocotb suite on Verilator,
# first parameter set of each module. The design is built from a copy of
# rtl/ whose file list also holds the cover and rule binds of dv/tb/.
# COV_PREBUILD builds run beside the cases, largest design first, so that the
# eight-port build starts at once and not when a worker reaches its case.
COV_DIR := $(BUILD)/coverage
COV_SIM := $(BUILD)/sim/verilator-coverage
COV_FIRST_SET ?= 1
COV_PREBUILD ?= 3
# C++ level of the model's fast files in the coverage builds
COV_OPT ?= -O1
coverage:
	@rm -rf $(COV_DIR); mkdir -p $(COV_DIR)/src/dv $(COV_SIM)
	@find $(COV_SIM) -name coverage.dat -delete
	@cp -r $(ROOT)/rtl $(COV_DIR)/src/; cp -r $(ROOT)/dv/tb $(COV_DIR)/src/dv/
	@cd $(ROOT); ls dv/tb/*.sv >> $(COV_DIR)/src/rtl/$(TOP).f
	@rc=0; export JTG_COVERAGE=1 JTG_SIMS=verilator JTG_FIRST_SET=$(COV_FIRST_SET) \
	  JTG_BUILD_DIR=$(BUILD)/sim RTL_DIR=$(COV_DIR)/src/rtl JTG_PREBUILD=$(COV_PREBUILD) \
	  JTG_COVERAGE_OPT=$(COV_OPT); \
	prebuild=; if [[ $(COV_PREBUILD) -gt 0 ]]; then \
	  $(PYTHON) $(ROOT)/dv/runner.py --prebuild > $(COV_DIR)/prebuild.log 2>&1 & prebuild=$$!; fi; \
	$(PYTHON) -m pytest $(ROOT)/dv/runner.py $(PYTEST_OPTS) --dist load \
	  -o cache_dir=$(COV_DIR)/pytest_cache --junitxml=$(COV_DIR)/junit.xml $(PYTEST_ARGS) || rc=1; \
	if [[ -n $$prebuild ]]; then wait $$prebuild || true; cat $(COV_DIR)/prebuild.log; fi; \
	dat=$$(find $(COV_SIM) -name coverage.dat); \
	verilator_coverage --annotate $(COV_DIR)/annotated $$dat > $(COV_DIR)/annotate.log || rc=1; \
	$(PYTHON) $(ROOT)/scripts/coverage_report.py $(COV_SIM) --source-root $(COV_DIR)/src \
	  --junit $(COV_DIR)/junit.xml --uncovered $(COV_DIR)/uncovered.txt || rc=1; \
	exit $$rc

# The register-file macros are used in synthesis (JTG_ASAP7_MACROS).
SYNTH_DEFINES ?= JTG_ASAP7_MACROS
# $(1): top, $(2): folder, $(3): -G words. These runs are timed by synthesis
# alone and take the settings of SYNTH_TIMING_WORDS (tools.mk).
synth_run = for lib in $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS); do test -f $$lib \
	  || { echo "synth: no Liberty file $$lib (is FLOW_HOME set?)"; exit 1; }; done; \
	rm -rf $(2); mkdir -p $(2); cd $(DESIGN_ROOT); \
	$(call SYNTH_CMD,$(FILELIST),$(SDC),$(2),$(SYNTH_DEFINES),$(3),$(1)) $(SYNTH_TIMING_WORDS) \
	  > $(2)/synth.log 2>&1 || { tail -n 40 $(2)/synth.log; exit 1; }; \
	test -s $(2)/summary.txt || { echo "synth: no summary written"; exit 1; }; \
	grep -Ev '^top ' $(2)/summary.txt | sed 's/^/synth: $(1): /'; \
	echo "synth: $$(grep -c '^Warning' $(2)/synth.log || true) warnings in $(2)/synth.log"

# With SYNTH_BLACKBOX="jtg_x .." those modules stay black boxes, and the
# results go to build/synth-boxed/.
SYNTH_DIR := $(BUILD)/synth$(if $(SYNTH_BLACKBOX),-boxed)
synth:
	@$(call synth_run,$(TOP),$(SYNTH_DIR),$(call gparams,$(DEFAULT_CONFIG)))

# One unit (UNIT=jtg_builder) as the top, at its default parameters, which
# are those of the default configuration, and for the link store the ports
# that the scheduler gives it. Same libraries and constraints, so its ports
# are timed as if they were the chip's.
UNIT ?=
synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: name the module, UNIT=jtg_x"; exit 1; }
	@$(call synth_run,$(UNIT),$(BUILD)/synth-unit/$(UNIT),$(call unit_words_$(UNIT),$(DEFAULT_CONFIG)))

# One port's flow scheduler alone, as synth-unit does it.
synth-sched:
	@$(MAKE) --no-print-directory synth-unit UNIT=jtg_sched

# The synthesis netlist against the RTL (run make synth first).
equiv:
	@test -s $(BUILD)/synth/$(TOP).v || { echo "equiv: no netlist; run make synth"; exit 1; }
	@cd $(DESIGN_ROOT); \
	$(call EQUIV_CMD,$(BUILD)/synth,$(BUILD)/equiv,$(FILELIST),$(SYNTH_DEFINES),$(call gparams,$(DEFAULT_CONFIG)))

# Layout. The whole block is far past what the router takes in one piece, so
# it is laid out a unit at a time, at the smallest configuration, from the
# one config and SDC of syn/. Each unit's folder is build/pnr/UNIT/.
PNR_CONFIG ?= 2_64_32
# The scheduler, some 150,000 cells at this configuration, is laid out by its
# parts. Its own module holds only their instances.
PNR_UNITS := jtg_builder jtg_verifier jtg_checker jtg_stats jtg_control \
  jtg_credit jtg_slowpath jtg_timebase jtg_sched_run jtg_sched_form \
  jtg_sched_profile jtg_sched_slip jtg_sched_wheel jtg_sched_queue jtg_sched_order \
  jtg_sched_select jtg_sched_hold jtg_sched_fields jtg_sched_links jtg_sched_commit \
  jtg_sched_table jtg_sched_purge
PNR_UNIT ?= jtg_builder
# more settings of the flow for one run, for example ASAP7_USE_VT="RVT LVT"
PNR_FLOW_ARGS ?=
PNR_DIR = $(BUILD)/pnr/$(PNR_UNIT)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base
# the configuration's parameters that each unit has
unit_params_jtg_builder := FLOWS_PER_PORT
unit_params_jtg_timebase :=
unit_params_jtg_credit := NUM_PORTS
unit_params_jtg_verifier := NUM_PORTS FLOWS_PER_PORT
unit_params_jtg_slowpath := NUM_PORTS FLOWS_PER_PORT
unit_params_jtg_stats := NUM_PORTS FLOWS_PER_PORT
unit_params_jtg_checker := NUM_PORTS FLOWS_PER_PORT WINDOW
unit_params_jtg_control := NUM_PORTS FLOWS_PER_PORT WINDOW
unit_params_jtg_sched_profile :=
unit_params_jtg_sched_order := FLOWS_PER_PORT
$(foreach u,run form table slip wheel queue select hold fields commit purge,$(eval unit_params_jtg_sched_$(u) := FLOWS_PER_PORT))
# the link store takes its sizes from jtg_sched (FLOWS_PER_PORT, and the
# write and read ports that the scheduler gives it)
unit_words_jtg_sched_links = -GFLOWS=$(word 2,$(subst _, ,$(1))) -GWRITES=20 -GREADS=2 -GCLEARS=2
unit_gparams = $(filter $(foreach n,$(unit_params_$(1)),-G$(n)=%),$(call gparams,$(2))) \
  $(call unit_words_$(1),$(2))
# flow settings of a single unit
# the wheel's register files go onto the track grid and a band on the layer
# above keeps vias off their pin edges, because the pins sit 24 nm from the
# macros' own supply straps and a via's pad there breaks the spacing. Its cells
# are placed less densely, because at the common density a clock leaf wire
# ended at one macro's clock pin within spacing of that macro's supply strap.
unit_flow_jtg_sched_wheel := POST_MACRO_PLACE_TCL=$(ROOT)/syn/macro_tracks.tcl \
  PRE_GLOBAL_ROUTE_TCL=$(ROOT)/syn/macro_keepout.tcl PLACE_DENSITY=0.50
# the queue and the holding set repair hold again after the clock tree with
# no cap on the buffers, because nearly every output of theirs comes from a
# register and needs more buffers at the fast corner than the common cap allows
unit_flow_jtg_sched_queue := POST_CTS_TCL=$(ROOT)/syn/hold_repair.tcl
unit_flow_jtg_sched_hold := POST_CTS_TCL=$(ROOT)/syn/hold_repair.tcl

pnr: pnr-synth pnr-layout pnr-report

pnr-synth:
	@test -n "$(filter $(PNR_UNIT),$(PNR_UNITS))" || { echo "pnr: PNR_UNIT is one of: $(PNR_UNITS)"; exit 1; }
	@for lib in $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS); do test -f $$lib \
	  || { echo "pnr: no Liberty file $$lib (is FLOW_HOME set?)"; exit 1; }; done
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR)/synth; cd $(DESIGN_ROOT); \
	$(call SYNTH_CMD,$(FILELIST),$(SDC),$(PNR_DIR)/synth,$(SYNTH_DEFINES),$(call unit_gparams,$(PNR_UNIT),$(PNR_CONFIG)),$(PNR_UNIT)) \
	  > $(PNR_DIR)/synth/synth.log 2>&1 || { tail -n 40 $(PNR_DIR)/synth/synth.log; exit 1; }; \
	grep -E '^(cells|worst_slack_ps) ' $(PNR_DIR)/synth/summary.txt | sed 's/^/pnr: $(PNR_UNIT): synthesis /'

pnr-layout:
	@test -s $(PNR_DIR)/synth/$(PNR_UNIT).v || { echo "pnr: no netlist; run make pnr-synth"; exit 1; }
	@cd $(PNR_DIR); echo "pnr: $(PNR_UNIT): layout, log in build/pnr/$(PNR_UNIT)/flow.log"; \
	$(call PNR_CMD,$(ROOT)/syn/config.mk,$(PNR_DIR)/synth/$(PNR_UNIT).v,DESIGN_NAME=$(PNR_UNIT) DESIGN_NICKNAME=$(PNR_UNIT) $(unit_flow_$(PNR_UNIT)) $(PNR_FLOW_ARGS)) \
	  > flow.log 2>&1 || { tail -n 40 flow.log; exit 1; }

pnr-report:
	@$(PYTHON) $(ROOT)/scripts/pnr_report.py $(PNR_DIR) $(PNR_UNIT)

# The routed netlist of PNR_UNIT against its RTL (after make pnr).
pnr-equiv:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "pnr-equiv: no routed netlist; run make pnr"; exit 1; }
	@cd $(DESIGN_ROOT); \
	$(call EQUIV_CMD,$(PNR_DIR)/synth,$(PNR_DIR)/equiv,$(FILELIST),$(SYNTH_DEFINES),$(call unit_gparams,$(PNR_UNIT),$(PNR_CONFIG)),$(PNR_UNIT),$(PNR_RESULTS)/6_final.v)

# The synthesis netlist of the top at PNR_CONFIG, with the PDK's cell models
# and the macro models, runs NETLIST_TESTS (the tests that NETLIST_FILTER
# matches) in the simulator in four states from X. Every test checks that the
# control outputs are known from reset on. The simulator runs the netlist
# under cocotb at a few cycles a second, hence the long time limit.
NETLIST_DIR := $(BUILD)/netlist
NETLIST_TESTS ?= test_top_back_to_back
NETLIST_FILTER ?= BackToBack64
NETLIST_TIMEOUT_S ?= 7200
CELL_MODELS = $(sort $(wildcard $(SYNTH_PLATFORM)/verilog/stdcell/*RVT*.v)) \
  $(SYNTH_PLATFORM)/verilog/stdcell/empty.v
netlist-test:
	@test -n "$(CELL_MODELS)" -a -f $(SYNTH_PLATFORM)/verilog/stdcell/empty.v \
	  || { echo "netlist-test: no cell models in $(SYNTH_PLATFORM)/verilog/stdcell"; exit 1; }
	@rm -rf $(NETLIST_DIR); mkdir -p $(NETLIST_DIR)/synth; cd $(DESIGN_ROOT); \
	$(call SYNTH_CMD,$(FILELIST),$(SDC),$(NETLIST_DIR)/synth,$(SYNTH_DEFINES),$(call gparams,$(PNR_CONFIG))) \
	  > $(NETLIST_DIR)/synth/synth.log 2>&1 || { tail -n 40 $(NETLIST_DIR)/synth/synth.log; exit 1; }; \
	grep -E '^cells ' $(NETLIST_DIR)/synth/summary.txt | sed 's/^/netlist-test: $(PNR_CONFIG): /'
	@printf '%s\n' $(CELL_MODELS) $(MACRO_MODELS) $(NETLIST_DIR)/synth/$(TOP).v > $(NETLIST_DIR)/netlist.f
	JTG_NETLIST=$(NETLIST_DIR)/netlist.f JTG_NETLIST_CONFIG=$(PNR_CONFIG) JTG_BUILD_DIR=$(NETLIST_DIR)/sim \
	  JTG_TESTS="$(NETLIST_TESTS)" COCOTB_TEST_FILTER="$(NETLIST_FILTER)" JTG_TIMEOUT_S=$(NETLIST_TIMEOUT_S) $(PYTHON) -m pytest $(ROOT)/dv/runner.py $(PYTEST_OPTS) \
	  --junitxml=$(NETLIST_DIR)/junit.xml $(PYTEST_ARGS)

# Every task of formal/*.sby, in parallel; fails unless each one passed.
formal:
	@rm -rf $(BUILD)/formal
	@$(PYTHON) $(ROOT)/formal/run.py $(BUILD)/formal

# the mutants' test runs: how many at once, and on which simulator
MUTANT_JOBS ?= $(NPROC)
MUTANT_SIM ?= verilator
mutants:
	$(PYTHON) $(ROOT)/scripts/run_mutants.py --jobs $(MUTANT_JOBS) --sim $(MUTANT_SIM) \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE)) $(MUTANT_UNITS)

tools:
	@$(TOOL_VERSION_CMDS)

clean:
	rm -rf $(BUILD)

# the value of a variable, for dv/runner.py run without make: make print-CONFIGS
print-%:
	@echo '$($*)'
