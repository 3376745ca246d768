export DESIGN_NAME = pdl_rfc_small

include $(dir $(DESIGN_CONFIG))config_common.mk
