export DESIGN_NAME = jfh_recover

include $(dir $(DESIGN_CONFIG))../common.mk
