module jfh_arb
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jfh_feed_cfg_t [NFEEDS-1:0] csr_feed_cfg,
    input logic          [NFEEDS-1:0] csr_feed_clear,

    input logic           [NRX-1:0] rx_arb_early_valid,
    input feed_t          [NRX-1:0] rx_arb_early_feed,
    input logic           [NRX-1:0] rx_arb_hdr_valid,
    input jfh_frame_hdr_t [NRX-1:0] rx_arb_hdr,
    input logic           [NRX-1:0] rx_arb_word_valid,
    input jfh_word_t      [NRX-1:0] rx_arb_word,

    output logic         [NPAIRS-1:0] arb_out_ct_start,
    output jfh_seg_hdr_t [NPAIRS-1:0] arb_out_ct_hdr,
    output logic         [NPAIRS-1:0] arb_out_ct_valid,
    output jfh_word_t    [NPAIRS-1:0] arb_out_ct_word,
    input  logic         [NPAIRS-1:0] out_arb_ct_ready,
    input  logic         [NPAIRS-1:0] out_arb_idle,

    output logic         [NLANES-1:0] arb_gb_rsv_valid,
    output jfh_rsv_req_t [NLANES-1:0] arb_gb_rsv,
    input  logic         [NLANES-1:0] gb_arb_rsv_ok,
    output logic         [NLANES-1:0] arb_gb_wr_hdr_valid,
    output jfh_wr_hdr_t  [NLANES-1:0] arb_gb_wr_hdr,
    input  logic         [NLANES-1:0] gb_arb_wr_hdr_ready,
    output logic         [NLANES-1:0] arb_gb_wr_word_valid,
    output jfh_word_t    [NLANES-1:0] arb_gb_wr_word,
    input  logic         [NLANES-1:0] gb_arb_wr_word_ready,
    input  logic         [NLANES-1:0] gb_arb_retire_valid,
    input  jfh_retire_t  [NLANES-1:0] gb_arb_retire,
    input  logic         [NPAIRS-1:0] gb_arb_drained_valid,
    input  feed_t        [NPAIRS-1:0] gb_arb_drained_feed,
    input  seq_t         [NFEEDS-1:0] gb_arb_drain_seq,
    input  logic         [NFEEDS-1:0] gb_arb_drain_epoch,
    output logic         [NLANES-1:0] arb_gb_dset_valid,
    output jfh_dset_t    [NLANES-1:0] arb_gb_dset,
    output logic                      arb_gb_close_valid,
    output jfh_close_t                arb_gb_close,
    input  logic         [NFEEDS-1:0] gb_arb_loss_pending,
    input  logic                      gb_arb_hole_valid,
    input  jfh_hole_t                 gb_arb_hole,

    output jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    output jfh_hole_evt_t  [NFEEDS-1:0] arb_rec_hole_evt,
    input  logic                        rec_arb_loss_valid,
    input  feed_t                       rec_arb_loss_feed,
    output logic                        arb_rec_loss_ready,

    output jfh_arb_evt_t [NRX-1:0] arb_csr_evt
);

endmodule
