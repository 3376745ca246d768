export DESIGN_NAME = pdl_rfc_layout

include $(dir $(DESIGN_CONFIG))config_common.mk

# The layout build's cache data fits fakeram7_128x64 best
PDL_MACROS                 = fakeram7_128x64 fakeregfile_128x64 fakeregfile_32x46
export POST_FINAL_REPORT_TCL = $(PDL_ROOT)/syn/pnr_corners.tcl

# Hold is repaired to 20 ps above zero, because the repair sees estimated
# wires and the routed parasitics of the final report can differ a little.
export HOLD_SLACK_MARGIN   = 20
