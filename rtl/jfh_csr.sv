module jfh_csr
  import jfh_pkg::*;
  import jfh_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic              apb_csr_psel,
    input  logic              apb_csr_penable,
    input  logic              apb_csr_pwrite,
    input  logic [ADDR_W-1:0] apb_csr_paddr,
    input  logic [      31:0] apb_csr_pwdata,
    input  logic [       3:0] apb_csr_pstrb,
    input  logic [       2:0] apb_csr_pprot,
    output logic [      31:0] csr_apb_prdata,
    output logic              csr_apb_pready,
    output logic              csr_apb_pslverr,

    output jfh_global_cfg_t              csr_cfg,
    output jfh_feed_cfg_t   [NFEEDS-1:0] csr_feed_cfg,
    output logic            [NFEEDS-1:0] csr_feed_clear,
    output logic            [   NRX-1:0] csr_line_enable,

    input jfh_rx_evt_t    [   NRX-1:0] rx_csr_evt,
    input jfh_arb_evt_t   [   NRX-1:0] arb_csr_evt,
    input jfh_rec_evt_t   [NFEEDS-1:0] rec_csr_evt,
    input jfh_feed_view_t [NFEEDS-1:0] arb_feed_view,
    input logic           [NFEEDS-1:0] gb_csr_feed_busy,
    input logic           [  PAGE_W:0] gb_csr_free_pages,
    input logic           [  PAGE_W:0] gb_csr_pool_pages
);

endmodule
