export DESIGN_NAME = pdl_mc_small

include $(dir $(DESIGN_CONFIG))config_common.mk

# The engine's answer queues and filter histories map to register files
PDL_MACROS                 = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
