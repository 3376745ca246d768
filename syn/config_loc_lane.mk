export DESIGN_NAME = pdl_loc_lane

include $(dir $(DESIGN_CONFIG))config_common.mk

# The lane's parameter defaults are those of the small build (two lanes, four
# table reads in flight), and it has no RAM.
PDL_MACROS                 =

# Port delays from the unit's own clock tree. The flow reads the
# synthesis clock period from the SDC file it is given, which here only
# sources the block's constraints.
export SDC_FILE            = $(PDL_ROOT)/syn/constraint_unit.sdc
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -n 's/^set clk_period //p' $(PDL_ROOT)/syn/constraint.sdc)

export POST_FINAL_REPORT_TCL = $(PDL_ROOT)/syn/pnr_corners.tcl

# Hold is repaired to 20 ps above zero, because the repair sees estimated
# wires and the routed parasitics of the final report can differ a little.
export HOLD_SLACK_MARGIN   = 20
