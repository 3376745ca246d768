export DESIGN_NAME = pdl_rfc_layout

include $(dir $(DESIGN_CONFIG))config_common.mk

# The layout build's cache data fits fakeram7_128x64 best
PDL_MACROS                 = fakeram7_128x64 fakeregfile_128x64 fakeregfile_32x46
