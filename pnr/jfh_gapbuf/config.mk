export DESIGN_NAME = jfh_gapbuf

# past 40,000 cells at the small build, so the unit is laid out at the reduced sizes of the layout
# build
JFH_BUILD = layout

# The detailed router keeps the routing grid of about a quarter of the die in memory at once,
# which at 40 % utilisation with M7 would need about 34 GB for this unit. A denser core and
# routing up to M6 (the global route put 0.8 % of its demand on M7) keep the layout's peak
# near 22 GB.
export CORE_UTILIZATION = 65
export MAX_ROUTING_LAYER = M6

# Hold is repaired to a 25 ps margin. Repaired to no margin, the routed layout missed hold at
# the fast corner by 12.4 ps from a bank's write-data flop to the write-data pin of its SRAM
# macro, whose hold time is 50 ps, because the routed parasitics differ from the estimates that
# the repair works on.
export HOLD_SLACK_MARGIN = 25

include $(dir $(DESIGN_CONFIG))../common.mk
