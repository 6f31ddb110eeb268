export DESIGN_NAME = jfh_csr

include $(dir $(DESIGN_CONFIG))../common.mk
