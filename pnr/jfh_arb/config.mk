export DESIGN_NAME = jfh_arb

# past 40,000 cells at the small build, so the unit is laid out at the reduced sizes of the layout
# build
JFH_BUILD = layout

include $(dir $(DESIGN_CONFIG))../common.mk
