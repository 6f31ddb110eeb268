export DESIGN_NAME = jfh_recover

# the unit has about 5,000 ports, so the die is sized for its pins rather than its cells
export CORE_UTILIZATION =
export DIE_AREA = 0 0 140 140
export CORE_AREA = 5 5 135 135

include $(dir $(DESIGN_CONFIG))../common.mk
