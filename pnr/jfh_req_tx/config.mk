export DESIGN_NAME = jfh_req_tx

include $(dir $(DESIGN_CONFIG))../common.mk
