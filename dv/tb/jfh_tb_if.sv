interface jfh_tb_if
  import jfh_pkg::*;
  import jfh_reg_pkg::ADDR_W;
(
    input logic clk
);
  logic                                   rst_n;
  logic          [  TS_W-1:0]             ptp_fh_time;

  logic                                   apb_fh_psel;
  logic                                   apb_fh_penable;
  logic                                   apb_fh_pwrite;
  logic          [ADDR_W-1:0]             apb_fh_paddr;
  logic          [      31:0]             apb_fh_pwdata;
  logic          [       3:0]             apb_fh_pstrb;
  logic          [       2:0]             apb_fh_pprot;
  logic          [      31:0]             fh_apb_prdata;
  logic                                   fh_apb_pready;
  logic                                   fh_apb_pslverr;

  logic          [   NRX-1:0][WORD_W-1:0] mac_fh_tdata;
  logic          [   NRX-1:0][KEEP_W-1:0] mac_fh_tkeep;
  logic          [   NRX-1:0]             mac_fh_tlast;
  logic          [   NRX-1:0]             mac_fh_tuser;
  logic          [   NRX-1:0]             mac_fh_tvalid;
  logic          [   NRX-1:0]             fh_mac_tready;

  logic          [NPAIRS-1:0][WORD_W-1:0] fh_app_tdata;
  logic          [NPAIRS-1:0][KEEP_W-1:0] fh_app_tkeep;
  logic          [NPAIRS-1:0]             fh_app_tlast;
  jfh_out_user_t [NPAIRS-1:0]             fh_app_tuser;
  logic          [NPAIRS-1:0]             fh_app_tvalid;
  logic          [NPAIRS-1:0]             app_fh_tready;

  logic          [WORD_W-1:0]             fh_req_tdata;
  logic          [KEEP_W-1:0]             fh_req_tkeep;
  logic                                   fh_req_tlast;
  logic                                   fh_req_tvalid;
  logic                                   req_fh_tready;
endinterface
