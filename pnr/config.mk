# layout of one engine unit on ASAP7, from the netlist of its own synthesis
PNR_DIR := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))

export PLATFORM = asap7
export DESIGN_NAME ?= $(PNR_TOP)
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

include $(PNR_DIR)/../syn/asap7_macros.mk

# slow corner for the steps, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan, overridden per unit
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY_LB_ADDON ?= 0.20

# repair every failing end, not the worst few
export TNS_END_PERCENT = 100
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0

# the reset is timed from the clock tree on
export PRE_CTS_TCL = $(PNR_DIR)/time_reset.tcl

# sign-off figures of each corner
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff_report.tcl
