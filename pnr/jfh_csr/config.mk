export DESIGN_NAME = jfh_csr

# the unit has about 5,000 ports, so the die is sized for its pins rather than its cells
export CORE_UTILIZATION = 22

include $(dir $(DESIGN_CONFIG))../common.mk
