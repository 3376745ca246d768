export DESIGN_NAME = pdl_rfc_large

include $(dir $(DESIGN_CONFIG))config_common.mk
