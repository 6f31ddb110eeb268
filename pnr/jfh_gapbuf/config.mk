export DESIGN_NAME = jfh_gapbuf

include $(dir $(DESIGN_CONFIG))../common.mk
