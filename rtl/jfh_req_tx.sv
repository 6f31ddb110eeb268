module jfh_req_tx
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input jfh_global_cfg_t csr_cfg,

    input  logic     rec_tx_valid,
    input  jfh_req_t rec_tx_req,
    output logic     tx_rec_ready,

    output logic [WORD_W-1:0] tx_mac_tdata,
    output logic [KEEP_W-1:0] tx_mac_tkeep,
    output logic              tx_mac_tlast,
    output logic              tx_mac_tvalid,
    input  logic              mac_tx_tready
);

endmodule
