export DESIGN_NAME = pdl_bsch

include $(dir $(DESIGN_CONFIG))config_common.mk

# The scheduler's parameter defaults are those of the small build, and its
# queues and write pool are in flops.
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

# The 28 bank interfaces give the scheduler 8,796 ports, which do not fit the
# edge of a die sized for 40% utilization at two tracks apart, so the die is
# sized by the pins instead.
export CORE_UTILIZATION    = 30
