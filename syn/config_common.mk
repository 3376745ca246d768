export PLATFORM            = asap7
export DESIGN_NICKNAME     = $(DESIGN_NAME)

PDL_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export VERILOG_FILES       = $(PDL_ROOT)/rtl/pdl_pkg.sv \
                             $(filter-out %/pdl_pkg.sv,$(sort $(wildcard $(PDL_ROOT)/rtl/pdl_*.sv)))
export VERILOG_DEFINES     = -D PDL_ASAP7_MACROS
export SDC_FILE            = $(PDL_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =

# Keep the unit hierarchy so ABC maps each module once; repeated units (bank
# queues, lookup banks, port ingresses) share one mapped module.
export SYNTH_HIERARCHICAL  = 1
# ABC's single delay-targeted mapping pass instead of five rounds of the speed
# script, which took most of an hour per lookup bank.
export ABC_AREA            = 1

# RAM macros picked by the wrappers
PDL_MACROS                 = fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach m,$(PDL_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(PDL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY     = fake.*

# Corners
# The macro Liberty files have one corner only, so they serve both.
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout
export MACRO_PLACE_HALO    = 2 2
export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
