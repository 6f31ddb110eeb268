export DESIGN_NAME = jfh_line_rx

include $(dir $(DESIGN_CONFIG))../common.mk
