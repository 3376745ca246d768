export DESIGN_NAME = pdl_loc_lane

include $(dir $(DESIGN_CONFIG))config_common.mk

# The lane's parameter defaults are those of the small build (two lanes, four
# table reads in flight), and it has no RAM.
PDL_MACROS                 =

export POST_FINAL_REPORT_TCL = $(PDL_ROOT)/syn/pnr_corners.tcl

# Hold is repaired to 20 ps above zero, because the repair sees estimated
# wires and the routed parasitics of the final report can differ a little.
export HOLD_SLACK_MARGIN   = 20
