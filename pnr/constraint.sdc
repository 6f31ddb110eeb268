# asap7 times are in picoseconds and capacitances in femtofarads
set clk_period 2560

create_clock -name clk -period $clk_period [get_ports clk]

# The uncertainty stands for the skew between the clock trees of two units,
# which no unit run sees, plus margin. The skew is taken here once and not
# again in the minimum delays.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# boundary budgets
set boundary_arrival [expr {$clk_period / 2}]

# The earliest change at an input is a neighbour's flop, DFFHQNx1 clock to
# QN at the fast corner (32 ps). An output is held only past the hold
# uncertainty, because the neighbour's own input check carries its flop's
# hold time.
set clock_to_q_fast 30
set output_hold 0

# Arrival at the boundary for ports whose driver is known to settle early
# or late, as port name and picoseconds after the clock edge, each with its
# driver and the reason. The driver's output delay is the period less this
# arrival and the receiver's input delay is the arrival, so the two sum to
# exactly one period.
set port_arrival [dict create]

# The block's own ports keep a quarter period each way, a budget for the
# registered interfaces of the MACs, the PTP unit, the APB master and the
# customer's logic, which lie outside the block.
foreach port {
  ptp_fh_time mac_fh_tdata mac_fh_tkeep mac_fh_tlast mac_fh_tuser mac_fh_tvalid
  app_fh_tready req_fh_tready apb_fh_psel apb_fh_penable apb_fh_pwrite
  apb_fh_paddr apb_fh_pwdata apb_fh_pstrb apb_fh_pprot
  ptp_rx_time mac_rx_tdata mac_rx_tkeep mac_rx_tlast mac_rx_tuser mac_rx_tvalid
  app_out_tready mac_tx_tready apb_csr_psel apb_csr_penable apb_csr_pwrite
  apb_csr_paddr apb_csr_pwdata apb_csr_pstrb apb_csr_pprot
} {
  dict set port_arrival $port [expr {$clk_period / 4}]
}
foreach port {
  fh_mac_tready fh_app_tdata fh_app_tkeep fh_app_tlast fh_app_tuser fh_app_tvalid
  fh_req_tdata fh_req_tkeep fh_req_tlast fh_req_tvalid
  fh_apb_prdata fh_apb_pready fh_apb_pslverr
  rx_mac_tready out_app_tdata out_app_tkeep out_app_tlast out_app_tuser out_app_tvalid
  tx_mac_tdata tx_mac_tkeep tx_mac_tlast tx_mac_tvalid
  csr_apb_prdata csr_apb_pready csr_apb_pslverr
} {
  dict set port_arrival $port [expr {$clk_period * 3 / 4}]
}

# Inside a unit rst_n is the output of the reset synchronizer of jfh_top
# through the block's reset tree, which is given a quarter period.
dict set port_arrival rst_n [expr {$clk_period / 4}]

# The configuration leaves flops of jfh_csr (260 ps in its synthesis), and
# the rest of a quarter period covers the wire to the far units.
foreach port {csr_cfg csr_feed_cfg csr_feed_clear csr_line_enable} {
  dict set port_arrival $port [expr {$clk_period / 4}]
}

# The words and headers of a line and their valids leave flops of
# jfh_line_rx (118 to 148 ps in its synthesis), so the line buffers of
# jfh_arb get the rest.
foreach port {rx_arb_word_valid rx_arb_word rx_arb_hdr_valid rx_arb_hdr} {
  dict set port_arrival $port 400
}

# The reservation answers, retires, drain reports, drain points, loss and
# hole state, drain passes and quota pressure of jfh_gapbuf leave its flops
# (109 to 190 ps in its synthesis), so the feed table of jfh_arb gets the
# rest.
foreach port {
  gb_arb_rsv_ok gb_arb_retire_valid gb_arb_retire gb_arb_drained_valid gb_arb_drained_feed
  gb_arb_drain_seq gb_arb_drain_epoch gb_arb_loss_pending gb_arb_hole_valid gb_arb_hole
  gb_arb_pass_valid gb_arb_pass gb_rec_pressure
} {
  dict set port_arrival $port 400
}

# The write ports of jfh_gapbuf decode their readies from their state and
# staging count (317 to 324 ps in its synthesis).
foreach port {gb_arb_wr_hdr_ready gb_arb_wr_word_ready} {
  dict set port_arrival $port [expr {$clk_period / 4}]
}

# The drain point updates leave the queue flops of jfh_arb_feedtab through
# its read selector (231 to 354 ps in its synthesis), and jfh_gapbuf takes
# them into its run points.
foreach port {arb_gb_dset_valid arb_gb_dset} {
  dict set port_arrival $port 600
}

# A buffered frame's header leaves the buffer queue of jfh_arb_lane through
# the line buffer's header selector (717 to 811 ps in its synthesis), and
# the write port of jfh_gapbuf takes it through its page request into the
# page manager.
foreach port {arb_gb_wr_hdr_valid arb_gb_wr_hdr} {
  dict set port_arrival $port 950
}

# The loss declaration leaves the offer registers of jfh_recover (177 ps in
# its synthesis), and the feed table of jfh_arb needs most of the period for
# its loss compares. Its valid is not named, because it is still gated by
# the feed's loss request after those registers.
dict set port_arrival rec_arb_loss 320

# Cut-through start and header are formed from the stage-2 flops of
# jfh_arb_decide (509 and 619 ps in its synthesis), and out_arb_idle leaves
# flops of jfh_out at 466 ps. jfh_out takes an offered start only with its
# idle and turns start and header into its ready outputs in about 470 ps,
# and jfh_arb_reader and jfh_gapbuf_emit accept a ready up to 2,197 and
# 2,210 ps at their flops.
foreach port {arb_out_ct_start arb_out_ct_hdr} {
  dict set port_arrival $port 850
}
dict set port_arrival out_arb_idle 620

# Cut-through words come from the line buffer RAM (218 ps clock to data) and
# the skid flops of jfh_arb_reader (341 ps in its synthesis), and jfh_out
# needs about 1,600 ps from them to its item FIFO.
dict set port_arrival arb_out_ct_word [expr {$clk_period / 4}]
foreach port {out_arb_ct_ready out_gb_word_ready} {
  dict set port_arrival $port 1500
}

# The drained records leave flops of jfh_gapbuf_emit (281 to 595 ps in its
# synthesis), and jfh_out needs about 1,620 ps from gb_out_word to its item
# FIFO.
foreach port {gb_out_hdr_valid gb_out_hdr gb_out_word_valid gb_out_word} {
  dict set port_arrival $port 700
}

# environment
set port_driver BUFx2_ASAP7_75t_R
set port_load 4.0

# Port delays count from the clock arrival at a flop of the unit, which in
# the assembled block stands for the launching or capturing flop of the
# neighbour. Counted from the ideal edge, a propagated tree would ask hold
# repair to cover the whole insertion delay at every input.
set reference_flop {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_flop $pin
    break
  }
}
set reference {}
if {[llength $reference_flop]} {
  set reference [list -reference_pin $reference_flop]
}

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# In jfh_top rst_n is the asynchronous reset and only reaches the reset
# synchronizer. In a unit it is the synchronizer's output and is timed like
# data.
if {[current_design] eq "jfh_top"} {
  set_false_path -from [get_ports rst_n]
}

# ports grouped by arrival
set input_groups [dict create]
foreach port $inputs {
  regsub {\[[0-9]+\]$} [get_name $port] {} base
  set arrival $boundary_arrival
  if {[dict exists $port_arrival $base]} {
    set arrival [dict get $port_arrival $base]
  }
  dict lappend input_groups $arrival $port
}
set output_groups [dict create]
foreach port $outputs {
  regsub {\[[0-9]+\]$} [get_name $port] {} base
  set arrival $boundary_arrival
  if {[dict exists $port_arrival $base]} {
    set arrival [dict get $port_arrival $base]
  }
  dict lappend output_groups $arrival $port
}

dict for {arrival ports} $input_groups {
  set_input_delay -max $arrival -clock clk {*}$reference $ports
  set_input_delay -min $clock_to_q_fast -clock clk {*}$reference $ports
}
dict for {arrival ports} $output_groups {
  set_output_delay -max [expr {$clk_period - $arrival}] -clock clk {*}$reference $ports
  set_output_delay -min $output_hold -clock clk {*}$reference $ports
}

set_driving_cell -lib_cell $port_driver -pin Y $inputs
set_load $port_load $outputs
