module jfh_line_rx
  import jfh_pkg::*;
#(
    parameter int LINE = 0,
    parameter bit RECOVERY = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input jfh_global_cfg_t              csr_cfg,
    input jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    input logic                         csr_line_enable,
    input logic            [  TS_W-1:0] ptp_rx_time,

    input  logic [WORD_W-1:0] mac_rx_tdata,
    input  logic [KEEP_W-1:0] mac_rx_tkeep,
    input  logic              mac_rx_tlast,
    input  logic              mac_rx_tuser,
    input  logic              mac_rx_tvalid,
    output logic              rx_mac_tready,

    output logic           rx_arb_early_valid,
    output feed_t          rx_arb_early_feed,
    output logic           rx_arb_hdr_valid,
    output jfh_frame_hdr_t rx_arb_hdr,
    output logic           rx_arb_word_valid,
    output jfh_word_t      rx_arb_word,

    output jfh_rx_evt_t rx_csr_evt
);

endmodule
