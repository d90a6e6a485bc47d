# Command lines of the team tools, included by the root Makefile.
# Only files in tools/ name these tools or hold their options; the Makefile,
# dv/runner.py and scripts/ reach them through the variables below.
# Versions and the step each tool runs: tools/README.rst.

TOOLS_DIR := $(ROOT)/tools

# every team tool the flow calls, for the check in .ci/run and `make tools`
TEAM_TOOLS := poppy gatesyn eqcheck laypnr
TOOL_VERSION_CMDS := poppy --version; gatesyn --version; eqcheck --version; \
  laypnr -version; verilator --version; slang --version; yosys -V; sby --version

# --- simulation -------------------------------------------------------------
# dv/runner.py runs the team simulator through this wrapper, which holds its
# command lines (build check, cocotb run with a random two-state start).
export JTG_SIM_TEAM := $(TOOLS_DIR)/sim_team.sh

# --- elaboration check ------------------------------------------------------
# Synthesis-grade lint: refuses latches, combinational loops, undriven and
# multiply driven nets. $(1): file list, $(2): more words (-G parameters).
# ELAB_BLACKBOX may name a clock-gate module that stays a black box.
ELAB_BLACKBOX ?=
ELAB_CHECK_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches \
  $(addprefix --blackbox ,$(ELAB_BLACKBOX)) -f $(1) $(2)
# a line of its output that is a finding
ELAB_FINDING := ^(Warning|ERROR):

# --- synthesis --------------------------------------------------------------
# ASAP7, slow corner (SS), RVT cells, NLDM; the register-file macros' Liberty
# files last (the first file sets the units).
SYNTH_PLATFORM := $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM)/lib/NLDM
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(addprefix $(SYNTH_LIB_DIR)/, \
  fakeregfile_32x46.lib fakeregfile_64x64.lib fakeregfile_128x64.lib)
# the platform's own list
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= 4
# modules left as black boxes, for a run that times the rest of the design
SYNTH_BLACKBOX ?=
# $(1): file list, $(2): SDC, $(3): output folder, $(4): defines, $(5): -G words,
# $(6): top (else TOP)
SYNTH_CMD = gatesyn $(TOOLS_DIR)/synth.tcl top $(or $(6),$(TOP)) filelist $(1) sdc $(2) \
  out $(3) stages $(3)/stages reset rst_ni threads $(SYNTH_THREADS) \
  libs '$(SYNTH_LIBS) $(if $(filter JTG_ASAP7_MACROS,$(4)),$(SYNTH_MACRO_LIBS))' \
  dont_use '$(SYNTH_DONT_USE)' defines '$(4)' params '$(patsubst -G%,%,$(5))' \
  blackbox '$(SYNTH_BLACKBOX)'

# Runs that are timed by synthesis alone (make synth, make synth-unit). The
# timing report takes wires by fan-out and adds no buffer, so synthesis builds
# the buffer trees of every net to 16 or more data pins itself instead of
# leaving them to layout, and aims at paths 5 % shorter than the period, so
# that the report keeps the margin that the optimizer's own estimate trades
# for area. The layout runs leave buffering to the router's repair.
SYNTH_TIMING_WORDS := estimate 'pin_trees 16 derate 0.05'

# --- equivalence (netlist against RTL) ---------------------------------------
# Proves the synthesis netlist equal to the RTL: writes the reference, the job
# and runs the checker in $(2), with its inputs one folder below (in/), as the
# checker wants. $(1): synthesis folder (TOP.v, stages/), $(2): folder,
# $(3): file list, $(4): defines, $(5): -G words, $(6): top (TOP when empty),
# $(7): netlist to prove (the synthesis one when empty). Only exit 0 is a proof.
EQUIV_LIBS = $(SYNTH_LIBS) $(if $(filter JTG_ASAP7_MACROS,$(4)),$(SYNTH_MACRO_LIBS))
EQUIV_BUDGET_S ?= 1800
EQUIV_CMD = rm -rf $(2); mkdir -p $(2)/in; cp $(or $(7),$(1)/$(or $(6),$(TOP)).v) $(2)/in/net.v; \
  cp -r $(1)/stages $(2)/in/st; \
  gatesyn ref --top $(or $(6),$(TOP)) $(addprefix --lib ,$(EQUIV_LIBS)) -o $(2)/in/ref.v \
    --findings $(2)/findings.txt -f $(3) $(addprefix -D,$(4)) $(5) > $(2)/ref.log 2>&1 \
    || { tail -n 20 $(2)/ref.log; exit 1; }; \
  { echo "input_paths:"; \
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
    echo "verilog_design1_top: '$(or $(6),$(TOP))'"; \
    echo "verilog_design2_top: '$(or $(6),$(TOP))'"; \
    echo "liberty_files: [$(subst $(space),$(comma) ,$(patsubst %,'%',$(strip $(EQUIV_LIBS))))]"; \
    echo "mode: replace"; \
    echo "golden_x: free"; \
    echo "coarse_cells: true"; \
    echo "clock: ['clk_i']"; \
    echo "hints: ['in/st']"; \
    echo "budget_wall_s: $(EQUIV_BUDGET_S)"; } > $(2)/job.yaml; \
  cd $(2) && eqcheck --config job.yaml > equiv.log 2>&1; rc=$$?; \
  grep -i 'verdict' equiv.log || tail -n 20 equiv.log; exit $$rc

# --- place and route ---------------------------------------------------------
# The ORFS flow with the router as its OpenROAD and the synthesis netlist,
# run in the current folder. $(1): ORFS config.mk, $(2): netlist, $(3): more
# make words (variables of the config).
PNR_CORES ?= 4
PNR_CMD = make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(1) \
  OPENROAD_EXE=$(shell command -v laypnr) SYNTH_NETLIST_FILES=$(2) NUM_CORES=$(PNR_CORES) $(3)
