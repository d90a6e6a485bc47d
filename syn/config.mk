# jtg_top in the OpenROAD flow scripts, ASAP7 with the register-file macros.
# The netlist comes from synthesis (SYNTH_NETLIST_FILES on the command line).

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM = asap7
export DESIGN_NAME = jtg_top
export DESIGN_NICKNAME = jtg_top
export SDC_FILE = $(SYN_DIR)/jtg_top.sdc

# register-file macros
MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(LIB_DIR)/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for optimization, both for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION = 40
# the control unit (over 8,000 pins) and the select stage (2,726) have more
# pins than a die at the common settings has slots, so their dies are sized by
# their pins, with a pin on every track and the core filled to a quarter
ifneq ($(filter $(DESIGN_NAME),jtg_control jtg_sched_select),)
export CORE_UTILIZATION = 25
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
# the scheduler's run unit passes the table buses through some 1,200 cells, so
# its die is sized by its 2,169 pins, with a pin on every track
ifeq ($(DESIGN_NAME),jtg_sched_run)
export CORE_UTILIZATION = 15
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Repair hold past zero, so that the fast corner keeps a margin after
# the estimated wires are replaced by extracted ones.
export HOLD_SLACK_MARGIN = 20

# slack and route figures of both corners for the report script
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_figures.tcl
