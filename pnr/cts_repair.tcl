# Timing repair after clock tree synthesis, in place of the flow's own.
# Units whose many input ports end at flops can need more hold buffers than
# the flow's cap of 20 % of the cells, so the cap is raised here.
repair_timing_helper -max_buffer_percent 50

set_placement_padding -global \
  -left $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT) \
  -right $::env(CELL_PAD_IN_SITES_DETAIL_PLACEMENT)
detailed_placement
check_placement -verbose
