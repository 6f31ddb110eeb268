module jfh_out
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic         arb_out_ct_start,
    input  jfh_seg_hdr_t arb_out_ct_hdr,
    input  logic         arb_out_ct_valid,
    input  jfh_word_t    arb_out_ct_word,
    output logic         out_arb_ct_ready,
    output logic         out_arb_idle,

    input  logic         gb_out_hdr_valid,
    input  jfh_seg_hdr_t gb_out_hdr,
    output logic         out_gb_hdr_ready,
    input  logic         gb_out_word_valid,
    input  jfh_word_t    gb_out_word,
    output logic         out_gb_word_ready,

    output logic          [WORD_W-1:0] out_app_tdata,
    output logic          [KEEP_W-1:0] out_app_tkeep,
    output logic                       out_app_tlast,
    output jfh_out_user_t              out_app_tuser,
    output logic                       out_app_tvalid,
    input  logic                       app_out_tready
);

endmodule
