module jfh_recover
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jfh_global_cfg_t              csr_cfg,
    input jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    input logic            [NFEEDS-1:0] csr_feed_clear,
    input logic            [   NRX-1:0] csr_line_enable,

    input  jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input  jfh_hole_evt_t  [NFEEDS-1:0] arb_rec_hole_evt,
    output logic                        rec_arb_loss_valid,
    output feed_t                       rec_arb_loss_feed,
    input  logic                        arb_rec_loss_ready,
    input  logic           [NFEEDS-1:0] gb_rec_pressure,

    output logic     rec_tx_valid,
    output jfh_req_t rec_tx_req,
    input  logic     tx_rec_ready,

    output jfh_rec_evt_t [NFEEDS-1:0] rec_csr_evt
);

endmodule
