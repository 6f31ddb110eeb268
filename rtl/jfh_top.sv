module jfh_top
  import jfh_pkg::*;
  import jfh_reg_pkg::ADDR_W;
(
    input logic            clk,
    input logic            rst_n,
    input logic [TS_W-1:0] ptp_fh_time,

    // apb4
    input  logic              apb_fh_psel,
    input  logic              apb_fh_penable,
    input  logic              apb_fh_pwrite,
    input  logic [ADDR_W-1:0] apb_fh_paddr,
    input  logic [      31:0] apb_fh_pwdata,
    input  logic [       3:0] apb_fh_pstrb,
    input  logic [       2:0] apb_fh_pprot,
    output logic [      31:0] fh_apb_prdata,
    output logic              fh_apb_pready,
    output logic              fh_apb_pslverr,

    // ingress, live lines then the recovery line
    input  logic [NRX-1:0][WORD_W-1:0] mac_fh_tdata,
    input  logic [NRX-1:0][KEEP_W-1:0] mac_fh_tkeep,
    input  logic [NRX-1:0]             mac_fh_tlast,
    input  logic [NRX-1:0]             mac_fh_tuser,
    input  logic [NRX-1:0]             mac_fh_tvalid,
    output logic [NRX-1:0]             fh_mac_tready,

    // record stream per pair
    output logic          [NPAIRS-1:0][WORD_W-1:0] fh_app_tdata,
    output logic          [NPAIRS-1:0][KEEP_W-1:0] fh_app_tkeep,
    output logic          [NPAIRS-1:0]             fh_app_tlast,
    output jfh_out_user_t [NPAIRS-1:0]             fh_app_tuser,
    output logic          [NPAIRS-1:0]             fh_app_tvalid,
    input  logic          [NPAIRS-1:0]             app_fh_tready,

    // retransmission requests
    output logic [WORD_W-1:0] fh_req_tdata,
    output logic [KEEP_W-1:0] fh_req_tkeep,
    output logic              fh_req_tlast,
    output logic              fh_req_tvalid,
    input  logic              req_fh_tready
);

  logic rst_sync_n;

  // configuration
  jfh_global_cfg_t csr_cfg;
  jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg;
  logic [NFEEDS-1:0] csr_feed_clear;
  logic [NRX-1:0] csr_line_enable;

  // parsers to arbitration
  logic [NRX-1:0] rx_arb_early_valid;
  feed_t [NRX-1:0] rx_arb_early_feed;
  logic [NRX-1:0] rx_arb_hdr_valid;
  jfh_frame_hdr_t [NRX-1:0] rx_arb_hdr;
  logic [NRX-1:0] rx_arb_word_valid;
  jfh_word_t [NRX-1:0] rx_arb_word;
  jfh_rx_evt_t [NRX-1:0] rx_csr_evt;

  // cut-through
  logic [NPAIRS-1:0] arb_out_ct_start;
  jfh_seg_hdr_t [NPAIRS-1:0] arb_out_ct_hdr;
  logic [NPAIRS-1:0] arb_out_ct_valid;
  jfh_word_t [NPAIRS-1:0] arb_out_ct_word;
  logic [NPAIRS-1:0] out_arb_ct_ready;
  logic [NPAIRS-1:0] out_arb_idle;

  // drain
  logic [NPAIRS-1:0] gb_out_hdr_valid;
  jfh_seg_hdr_t [NPAIRS-1:0] gb_out_hdr;
  logic [NPAIRS-1:0] out_gb_hdr_ready;
  logic [NPAIRS-1:0] gb_out_word_valid;
  jfh_word_t [NPAIRS-1:0] gb_out_word;
  logic [NPAIRS-1:0] out_gb_word_ready;

  // arbitration to gap buffer
  logic [NLANES-1:0] arb_gb_rsv_valid;
  jfh_rsv_req_t [NLANES-1:0] arb_gb_rsv;
  logic [NLANES-1:0] gb_arb_rsv_ok;
  logic [NLANES-1:0] arb_gb_wr_hdr_valid;
  jfh_wr_hdr_t [NLANES-1:0] arb_gb_wr_hdr;
  logic [NLANES-1:0] gb_arb_wr_hdr_ready;
  logic [NLANES-1:0] arb_gb_wr_word_valid;
  jfh_word_t [NLANES-1:0] arb_gb_wr_word;
  logic [NLANES-1:0] gb_arb_wr_word_ready;
  logic [NLANES-1:0] gb_arb_retire_valid;
  jfh_retire_t [NLANES-1:0] gb_arb_retire;
  logic [NPAIRS-1:0] gb_arb_drained_valid;
  feed_t [NPAIRS-1:0] gb_arb_drained_feed;
  seq_t [NFEEDS-1:0] gb_arb_drain_seq;
  logic [NFEEDS-1:0] gb_arb_drain_epoch;
  logic [NLANES-1:0] arb_gb_dset_valid;
  jfh_dset_t [NLANES-1:0] arb_gb_dset;
  logic arb_gb_close_valid;
  jfh_close_t arb_gb_close;
  logic [NFEEDS-1:0] gb_arb_loss_pending;
  logic gb_arb_hole_valid;
  jfh_hole_t gb_arb_hole;
  logic [NPAIRS-1:0] gb_arb_pass_valid;
  jfh_pass_t [NPAIRS-1:0] gb_arb_pass;

  // feed state and recovery
  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view;
  jfh_hole_evt_t [NFEEDS-1:0] arb_rec_hole_evt;
  logic rec_arb_loss_valid;
  jfh_loss_t rec_arb_loss;
  logic rec_tx_valid;
  jfh_req_t rec_tx_req;
  logic tx_rec_ready;

  // status and counters
  jfh_arb_evt_t [NRX-1:0] arb_csr_evt;
  jfh_rec_evt_t [NFEEDS-1:0] rec_csr_evt;
  logic [NFEEDS-1:0] gb_csr_feed_busy;
  logic [NPAIRS-1:0][NFEEDS-1:0] out_csr_feed_busy;
  logic [PAGE_W:0] gb_csr_free_pages;
  logic [PAGE_W:0] gb_csr_pool_pages;

  jfh_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // line parsers
  for (genvar line = 0; line < NRX; line++) begin : g_line
    jfh_line_rx #(
        .LINE(line),
        .RECOVERY(line == REC_LINE)
    ) u_line_rx (
        .clk(clk),
        .rst_n(rst_sync_n),
        .csr_cfg(csr_cfg),
        .csr_feed_cfg(csr_feed_cfg),
        .csr_line_enable(csr_line_enable[line]),
        .ptp_rx_time(ptp_fh_time),
        .mac_rx_tdata(mac_fh_tdata[line]),
        .mac_rx_tkeep(mac_fh_tkeep[line]),
        .mac_rx_tlast(mac_fh_tlast[line]),
        .mac_rx_tuser(mac_fh_tuser[line]),
        .mac_rx_tvalid(mac_fh_tvalid[line]),
        .rx_mac_tready(fh_mac_tready[line]),
        .rx_arb_early_valid(rx_arb_early_valid[line]),
        .rx_arb_early_feed(rx_arb_early_feed[line]),
        .rx_arb_hdr_valid(rx_arb_hdr_valid[line]),
        .rx_arb_hdr(rx_arb_hdr[line]),
        .rx_arb_word_valid(rx_arb_word_valid[line]),
        .rx_arb_word(rx_arb_word[line]),
        .rx_csr_evt(rx_csr_evt[line])
    );
  end

  jfh_arb u_arb (
      .clk(clk),
      .rst_n(rst_sync_n),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .rx_arb_early_valid(rx_arb_early_valid),
      .rx_arb_early_feed(rx_arb_early_feed),
      .rx_arb_hdr_valid(rx_arb_hdr_valid),
      .rx_arb_hdr(rx_arb_hdr),
      .rx_arb_word_valid(rx_arb_word_valid),
      .rx_arb_word(rx_arb_word),
      .arb_out_ct_start(arb_out_ct_start),
      .arb_out_ct_hdr(arb_out_ct_hdr),
      .arb_out_ct_valid(arb_out_ct_valid),
      .arb_out_ct_word(arb_out_ct_word),
      .out_arb_ct_ready(out_arb_ct_ready),
      .out_arb_idle(out_arb_idle),
      .arb_gb_rsv_valid(arb_gb_rsv_valid),
      .arb_gb_rsv(arb_gb_rsv),
      .gb_arb_rsv_ok(gb_arb_rsv_ok),
      .arb_gb_wr_hdr_valid(arb_gb_wr_hdr_valid),
      .arb_gb_wr_hdr(arb_gb_wr_hdr),
      .gb_arb_wr_hdr_ready(gb_arb_wr_hdr_ready),
      .arb_gb_wr_word_valid(arb_gb_wr_word_valid),
      .arb_gb_wr_word(arb_gb_wr_word),
      .gb_arb_wr_word_ready(gb_arb_wr_word_ready),
      .gb_arb_retire_valid(gb_arb_retire_valid),
      .gb_arb_retire(gb_arb_retire),
      .gb_arb_drained_valid(gb_arb_drained_valid),
      .gb_arb_drained_feed(gb_arb_drained_feed),
      .gb_arb_drain_seq(gb_arb_drain_seq),
      .gb_arb_drain_epoch(gb_arb_drain_epoch),
      .arb_gb_dset_valid(arb_gb_dset_valid),
      .arb_gb_dset(arb_gb_dset),
      .arb_gb_close_valid(arb_gb_close_valid),
      .arb_gb_close(arb_gb_close),
      .gb_arb_loss_pending(gb_arb_loss_pending),
      .gb_arb_hole_valid(gb_arb_hole_valid),
      .gb_arb_hole(gb_arb_hole),
      .gb_arb_pass_valid(gb_arb_pass_valid),
      .gb_arb_pass(gb_arb_pass),
      .arb_feed_view(arb_feed_view),
      .arb_rec_hole_evt(arb_rec_hole_evt),
      .rec_arb_loss_valid(rec_arb_loss_valid),
      .rec_arb_loss(rec_arb_loss),
      .arb_csr_evt(arb_csr_evt)
  );

  jfh_gapbuf u_gapbuf (
      .clk(clk),
      .rst_n(rst_sync_n),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .arb_feed_view(arb_feed_view),
      .arb_gb_rsv_valid(arb_gb_rsv_valid),
      .arb_gb_rsv(arb_gb_rsv),
      .gb_arb_rsv_ok(gb_arb_rsv_ok),
      .arb_gb_wr_hdr_valid(arb_gb_wr_hdr_valid),
      .arb_gb_wr_hdr(arb_gb_wr_hdr),
      .gb_arb_wr_hdr_ready(gb_arb_wr_hdr_ready),
      .arb_gb_wr_word_valid(arb_gb_wr_word_valid),
      .arb_gb_wr_word(arb_gb_wr_word),
      .gb_arb_wr_word_ready(gb_arb_wr_word_ready),
      .gb_arb_retire_valid(gb_arb_retire_valid),
      .gb_arb_retire(gb_arb_retire),
      .gb_arb_drained_valid(gb_arb_drained_valid),
      .gb_arb_drained_feed(gb_arb_drained_feed),
      .gb_arb_drain_seq(gb_arb_drain_seq),
      .gb_arb_drain_epoch(gb_arb_drain_epoch),
      .arb_gb_dset_valid(arb_gb_dset_valid),
      .arb_gb_dset(arb_gb_dset),
      .arb_gb_close_valid(arb_gb_close_valid),
      .arb_gb_close(arb_gb_close),
      .gb_arb_loss_pending(gb_arb_loss_pending),
      .gb_arb_hole_valid(gb_arb_hole_valid),
      .gb_arb_hole(gb_arb_hole),
      .gb_arb_pass_valid(gb_arb_pass_valid),
      .gb_arb_pass(gb_arb_pass),
      .gb_out_hdr_valid(gb_out_hdr_valid),
      .gb_out_hdr(gb_out_hdr),
      .out_gb_hdr_ready(out_gb_hdr_ready),
      .gb_out_word_valid(gb_out_word_valid),
      .gb_out_word(gb_out_word),
      .out_gb_word_ready(out_gb_word_ready),
      // jfh_recover learns of a refusal from the feed view, so the pressure pulse is left open
      /* verilator lint_off PINCONNECTEMPTY */
      .gb_rec_pressure(),
      /* verilator lint_on PINCONNECTEMPTY */
      .gb_csr_feed_busy(gb_csr_feed_busy),
      .gb_csr_free_pages(gb_csr_free_pages),
      .gb_csr_pool_pages(gb_csr_pool_pages)
  );

  // output lanes
  for (genvar pair = 0; pair < NPAIRS; pair++) begin : g_pair
    jfh_out u_out (
        .clk(clk),
        .rst_n(rst_sync_n),
        .arb_out_ct_start(arb_out_ct_start[pair]),
        .arb_out_ct_hdr(arb_out_ct_hdr[pair]),
        .arb_out_ct_valid(arb_out_ct_valid[pair]),
        .arb_out_ct_word(arb_out_ct_word[pair]),
        .out_arb_ct_ready(out_arb_ct_ready[pair]),
        .out_arb_idle(out_arb_idle[pair]),
        .gb_out_hdr_valid(gb_out_hdr_valid[pair]),
        .gb_out_hdr(gb_out_hdr[pair]),
        .out_gb_hdr_ready(out_gb_hdr_ready[pair]),
        .gb_out_word_valid(gb_out_word_valid[pair]),
        .gb_out_word(gb_out_word[pair]),
        .out_gb_word_ready(out_gb_word_ready[pair]),
        .out_app_tdata(fh_app_tdata[pair]),
        .out_app_tkeep(fh_app_tkeep[pair]),
        .out_app_tlast(fh_app_tlast[pair]),
        .out_app_tuser(fh_app_tuser[pair]),
        .out_app_tvalid(fh_app_tvalid[pair]),
        .app_out_tready(app_fh_tready[pair]),
        .out_csr_feed_busy(out_csr_feed_busy[pair])
    );
  end

  jfh_recover u_recover (
      .clk(clk),
      .rst_n(rst_sync_n),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .csr_line_enable(csr_line_enable),
      .arb_feed_view(arb_feed_view),
      .arb_rec_hole_evt(arb_rec_hole_evt),
      .rec_arb_loss_valid(rec_arb_loss_valid),
      .rec_arb_loss(rec_arb_loss),
      .rec_tx_valid(rec_tx_valid),
      .rec_tx_req(rec_tx_req),
      .tx_rec_ready(tx_rec_ready),
      .rec_csr_evt(rec_csr_evt)
  );

  jfh_req_tx u_req_tx (
      .clk(clk),
      .rst_n(rst_sync_n),
      .csr_cfg(csr_cfg),
      .rec_tx_valid(rec_tx_valid),
      .rec_tx_req(rec_tx_req),
      .tx_rec_ready(tx_rec_ready),
      .tx_mac_tdata(fh_req_tdata),
      .tx_mac_tkeep(fh_req_tkeep),
      .tx_mac_tlast(fh_req_tlast),
      .tx_mac_tvalid(fh_req_tvalid),
      .mac_tx_tready(req_fh_tready)
  );

  jfh_csr u_csr (
      .clk(clk),
      .rst_n(rst_sync_n),
      .apb_csr_psel(apb_fh_psel),
      .apb_csr_penable(apb_fh_penable),
      .apb_csr_pwrite(apb_fh_pwrite),
      .apb_csr_paddr(apb_fh_paddr),
      .apb_csr_pwdata(apb_fh_pwdata),
      .apb_csr_pstrb(apb_fh_pstrb),
      .apb_csr_pprot(apb_fh_pprot),
      .csr_apb_prdata(fh_apb_prdata),
      .csr_apb_pready(fh_apb_pready),
      .csr_apb_pslverr(fh_apb_pslverr),
      .csr_cfg(csr_cfg),
      .csr_feed_cfg(csr_feed_cfg),
      .csr_feed_clear(csr_feed_clear),
      .csr_line_enable(csr_line_enable),
      .rx_csr_evt(rx_csr_evt),
      .arb_csr_evt(arb_csr_evt),
      .rec_csr_evt(rec_csr_evt),
      .arb_feed_view(arb_feed_view),
      .gb_csr_feed_busy(gb_csr_feed_busy),
      .out_csr_feed_busy(out_csr_feed_busy),
      .gb_csr_free_pages(gb_csr_free_pages),
      .gb_csr_pool_pages(gb_csr_pool_pages)
  );

endmodule
