export DESIGN_NAME = pdl_rc_bank

include $(dir $(DESIGN_CONFIG))config_common.mk

# One lookup bank of the small build, with its cache data and tag macros
PDL_MACROS                 = fakeram7_256x32 fakeregfile_128x64

export POST_FINAL_REPORT_TCL = $(PDL_ROOT)/syn/pnr_corners.tcl

# Hold is repaired to 20 ps above zero, because the repair sees estimated
# wires and the routed parasitics of the final report can differ a little.
export HOLD_SLACK_MARGIN   = 20
