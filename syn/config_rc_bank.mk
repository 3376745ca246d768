export DESIGN_NAME = pdl_rc_bank_large

include $(dir $(DESIGN_CONFIG))config_common.mk

# One lookup bank of the large build, with its 35 data and 16 tag macros
PDL_MACROS                 = fakeram7_256x32 fakeregfile_128x64

# Port delays from the unit's own clock tree. The flow reads the
# synthesis clock period from the SDC file it is given, which here only
# sources the block's constraints.
export SDC_FILE            = $(PDL_ROOT)/syn/constraint_unit.sdc
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -n 's/^set clk_period //p' $(PDL_ROOT)/syn/constraint.sdc)

export POST_FINAL_REPORT_TCL = $(PDL_ROOT)/syn/pnr_corners.tcl

# Hold is repaired to 20 ps above zero, because the repair sees estimated
# wires and the routed parasitics of the final report can differ a little.
export HOLD_SLACK_MARGIN   = 20

# Two buffers that repair_design puts between the macro columns find no free
# site within the default reach of detailed placement, so it may move cells
# twice as far.
export DETAIL_PLACEMENT_ARGS = -max_displacement {1000 200}
