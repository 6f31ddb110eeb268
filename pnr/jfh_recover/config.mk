export DESIGN_NAME = jfh_recover

# The unit has about 5,000 ports, so the die is sized for its pins. The pins
# use two layers each way to keep the die small, because the detailed
# router's memory grows with the die area.
export CORE_UTILIZATION =
export DIE_AREA = 0 0 100 100
export CORE_AREA = 5 5 95 95
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# hold repair after clock tree synthesis with a raised buffer cap, which its layout under the
# earlier minimum delays from the ideal clock edge needed (4,492 buffers)
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))../cts_repair.tcl

# hold is repaired to a 10 ps margin, because the routed parasitics, which the
# repair after clock tree synthesis only estimates, took 1 ps of hold slack
export HOLD_SLACK_MARGIN = 10

include $(dir $(DESIGN_CONFIG))../common.mk
