+define+JFH_PROOF
+define+JFH_LAYOUT
rtl/jfh_pkg.sv
rtl/jfh_reg_pkg.sv
rtl/jfh_reset_sync.sv
rtl/jfh_fifo.sv
rtl/jfh_ram_1p.sv
rtl/jfh_ram_1r1w.sv
rtl/jfh_line_rx_match.sv
rtl/jfh_line_rx_walk.sv
rtl/jfh_line_rx.sv
rtl/jfh_arb_pkg.sv
rtl/jfh_arb_linebuf.sv
rtl/jfh_arb_reader.sv
rtl/jfh_arb_decide.sv
rtl/jfh_arb_lane.sv
rtl/jfh_arb_feed.sv
rtl/jfh_arb_feedtab.sv
rtl/jfh_arb.sv
rtl/jfh_gapbuf_pkg.sv
rtl/jfh_gapbuf_store.sv
rtl/jfh_gapbuf_link.sv
rtl/jfh_gapbuf_free.sv
rtl/jfh_gapbuf_rsv.sv
rtl/jfh_gapbuf_write.sv
rtl/jfh_gapbuf_issue.sv
rtl/jfh_gapbuf_emit.sv
rtl/jfh_gapbuf_drain.sv
rtl/jfh_gapbuf.sv
rtl/jfh_out_pkg.sv
rtl/jfh_out_walk.sv
rtl/jfh_out_beat.sv
rtl/jfh_out.sv
rtl/jfh_recover_rr.sv
rtl/jfh_recover_feed.sv
rtl/jfh_recover.sv
rtl/jfh_req_tx.sv
rtl/jfh_csr_pkg.sv
rtl/jfh_csr_counter.sv
rtl/jfh_csr_line.sv
rtl/jfh_csr_feed.sv
rtl/jfh_csr.sv
rtl/jfh_top.sv
