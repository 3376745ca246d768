export DESIGN_NAME = pdl_rfc_layout

include $(dir $(DESIGN_CONFIG))config_common.mk

# The cache data is built of rows one fakeram7_256x32 deep, also in the
# layout build
PDL_MACROS                 = fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46
