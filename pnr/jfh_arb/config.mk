export DESIGN_NAME = jfh_arb

include $(dir $(DESIGN_CONFIG))../common.mk
