module jfh_gapbuf
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jfh_global_cfg_t              csr_cfg,
    input jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    input logic            [NFEEDS-1:0] csr_feed_clear,
    input jfh_feed_view_t  [NFEEDS-1:0] arb_feed_view,

    input  logic         [NLANES-1:0] arb_gb_rsv_valid,
    input  jfh_rsv_req_t [NLANES-1:0] arb_gb_rsv,
    output logic         [NLANES-1:0] gb_arb_rsv_ok,
    input  logic         [NLANES-1:0] arb_gb_wr_hdr_valid,
    input  jfh_wr_hdr_t  [NLANES-1:0] arb_gb_wr_hdr,
    output logic         [NLANES-1:0] gb_arb_wr_hdr_ready,
    input  logic         [NLANES-1:0] arb_gb_wr_word_valid,
    input  jfh_word_t    [NLANES-1:0] arb_gb_wr_word,
    output logic         [NLANES-1:0] gb_arb_wr_word_ready,
    output logic         [NLANES-1:0] gb_arb_retire_valid,
    output jfh_retire_t  [NLANES-1:0] gb_arb_retire,
    output logic         [NPAIRS-1:0] gb_arb_drained_valid,
    output feed_t        [NPAIRS-1:0] gb_arb_drained_feed,
    output seq_t         [NFEEDS-1:0] gb_arb_drain_seq,
    output logic         [NFEEDS-1:0] gb_arb_drain_epoch,
    input  logic         [NLANES-1:0] arb_gb_dset_valid,
    input  jfh_dset_t    [NLANES-1:0] arb_gb_dset,
    input  logic                      arb_gb_close_valid,
    input  jfh_close_t                arb_gb_close,
    output logic         [NFEEDS-1:0] gb_arb_loss_pending,
    output logic                      gb_arb_hole_valid,
    output jfh_hole_t                 gb_arb_hole,

    output logic         [NPAIRS-1:0] gb_out_hdr_valid,
    output jfh_seg_hdr_t [NPAIRS-1:0] gb_out_hdr,
    input  logic         [NPAIRS-1:0] out_gb_hdr_ready,
    output logic         [NPAIRS-1:0] gb_out_word_valid,
    output jfh_word_t    [NPAIRS-1:0] gb_out_word,
    input  logic         [NPAIRS-1:0] out_gb_word_ready,

    output logic [NFEEDS-1:0] gb_rec_pressure,
    output logic [NFEEDS-1:0] gb_csr_feed_busy,
    output logic [  PAGE_W:0] gb_csr_free_pages,
    output logic [  PAGE_W:0] gb_csr_pool_pages
);

endmodule
