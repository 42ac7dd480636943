# Layout of one unit or build with the stock flow, on top of the synthesis settings.
include $(TIC_ROOT)/syn/config.mk

# FLOORPLAN
# A block with RAM macros gets a fixed square die of TIC_DIE_SIZE um, because a die sized by
# utilization alone is narrower than the macros. Without it the die follows the utilization, or
# the pin count where that needs more edge (syn/pnr_floorplan.tcl).
ifneq ($(TIC_DIE_SIZE),)
export DIE_AREA = 0 0 $(TIC_DIE_SIZE) $(TIC_DIE_SIZE)
export CORE_AREA = 5 5 $(shell expr $(TIC_DIE_SIZE) - 5) $(shell expr $(TIC_DIE_SIZE) - 5)
else
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export TIC_PIN_PITCH ?= 0.2
export PRE_FLOORPLAN_TCL = $(TIC_ROOT)/syn/pnr_floorplan.tcl
endif
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 4 4

# TIMING REPAIR
# Hold is repaired at both corners with a margin (20 ps unless HOLD_SLACK_MARGIN is given), so that
# detailed routing does not reopen it.
export HOLD_SLACK_MARGIN ?= 20
export TNS_END_PERCENT = 100

# REPORTS
export POST_FINAL_REPORT_TCL = $(TIC_ROOT)/syn/pnr_slack.tcl
