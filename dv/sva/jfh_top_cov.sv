module jfh_top_cov
  import jfh_pkg::*;
(
    input logic clk,
    input logic rst_sync_n,

    input logic [NRX-1:0][WORD_W-1:0] mac_fh_tdata,
    input logic [NRX-1:0]             mac_fh_tlast,
    input logic [NRX-1:0]             mac_fh_tvalid,

    input jfh_out_user_t [NPAIRS-1:0] fh_app_tuser,
    input logic          [NPAIRS-1:0] fh_app_tlast,
    input logic          [NPAIRS-1:0] fh_app_tvalid,
    input logic          [NPAIRS-1:0] app_fh_tready
);

  localparam int ETHERTYPE_VLAN = 16'h8100;

  typedef enum int {
    KIND_LINE_A   = 0,
    KIND_LINE_B   = 1,
    KIND_RECOVERY = 2
  } line_kind_e;

  int sample_pair;
  jfh_rec_kind_e sample_record;
  logic sample_good;
  line_kind_e sample_line_kind;
  logic sample_tagged;
  logic [NRX-1:0] frame_start_q;

  covergroup cg_record;
    cp_pair: coverpoint sample_pair {bins pair[] = {[0 : NPAIRS - 1]};}
    cp_record: coverpoint sample_record {
      bins msg = {REC_MSG}; bins end_record = {REC_END}; bins gap = {REC_GAP}; bins ses = {REC_SES};
    }
    cx_pair_record: cross cp_pair, cp_record;
    cp_end_status: coverpoint sample_good iff (sample_record == REC_END) {
      bins bad = {1'b0}; bins good = {1'b1};
    }
  endgroup

  covergroup cg_framing;
    cp_line_kind: coverpoint sample_line_kind {
      bins line_a = {KIND_LINE_A}; bins line_b = {KIND_LINE_B}; bins recovery = {KIND_RECOVERY};
    }
    cp_tagged: coverpoint sample_tagged {bins untagged = {1'b0}; bins vlan = {1'b1};}
    cx_kind_tagged: cross cp_line_kind, cp_tagged;
  endgroup

  cg_record  record_cov = new;
  cg_framing framing_cov = new;

  // second beat of a frame holds the ethertype in bytes 12 and 13
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      frame_start_q <= '1;
    end else begin
      for (int line = 0; line < NRX; line++) begin
        if (mac_fh_tvalid[line]) begin
          frame_start_q[line] <= mac_fh_tlast[line];
        end
      end
    end
  end

  logic [NRX-1:0] second_beat_q;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      second_beat_q <= '0;
    end else begin
      for (int line = 0; line < NRX; line++) begin
        if (mac_fh_tvalid[line]) begin
          second_beat_q[line] <= frame_start_q[line] && !mac_fh_tlast[line];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_sync_n) begin
      for (int pair = 0; pair < NPAIRS; pair++) begin
        if (fh_app_tvalid[pair] && app_fh_tready[pair] && fh_app_tlast[pair]) begin
          sample_pair   = pair;
          sample_record = fh_app_tuser[pair].kind;
          sample_good   = fh_app_tuser[pair].good;
          record_cov.sample();
        end
      end
      for (int line = 0; line < NRX; line++) begin
        if (mac_fh_tvalid[line] && second_beat_q[line]) begin
          sample_line_kind = (line == REC_LINE) ? KIND_RECOVERY :
              (line % 2 == 0) ? KIND_LINE_A : KIND_LINE_B;
          sample_tagged = ({mac_fh_tdata[line][39:32], mac_fh_tdata[line][47:40]} ==
                           ETHERTYPE_VLAN);
          framing_cov.sample();
        end
      end
    end
  end

endmodule

bind jfh_top jfh_top_cov u_top_cov (.*);
