export DESIGN_NAME = jfh_recover

# the unit has about 5,000 ports, so the die is sized for its pins rather than its cells
export CORE_UTILIZATION =
export DIE_AREA = 0 0 140 140
export CORE_AREA = 5 5 135 135

# its view inputs end at flops, so hold repair needs more buffers than the default cap
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../cts_repair.tcl

include $(dir $(DESIGN_CONFIG))../common.mk
