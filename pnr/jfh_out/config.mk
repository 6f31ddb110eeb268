export DESIGN_NAME = jfh_out

include $(dir $(DESIGN_CONFIG))../common.mk
