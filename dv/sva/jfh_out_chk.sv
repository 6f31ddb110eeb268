// the checker samples rst_n to disable its properties, which the design resets on asynchronously
/* verilator lint_off SYNCASYNCNET */
module jfh_out_chk
  import jfh_pkg::*;
#(
    parameter int TRACK_DEPTH = 2 ** $clog2(jfh_out_pkg::SEG_DEPTH + 2),
    parameter int TRACK_PTR_W = $clog2(TRACK_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic         arb_out_ct_start,
    // only the kind, buffered and area length fields of a header are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input jfh_seg_hdr_t arb_out_ct_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         arb_out_ct_valid,
    input jfh_word_t    arb_out_ct_word,
    input logic         out_arb_ct_ready,
    input logic         out_arb_idle,

    input logic         gb_out_hdr_valid,
    input jfh_seg_hdr_t gb_out_hdr,
    input logic         out_gb_hdr_ready,
    input logic         gb_out_word_valid,
    input jfh_word_t    gb_out_word,
    input logic         out_gb_word_ready,

    input logic          [WORD_W-1:0] out_app_tdata,
    input logic          [KEEP_W-1:0] out_app_tkeep,
    input logic                       out_app_tlast,
    input jfh_out_user_t              out_app_tuser,
    input logic                       out_app_tvalid,
    input logic                       app_out_tready,

    input logic [NFEEDS-1:0] out_csr_feed_busy,

    input logic track_push,
    input logic track_pop,
    input logic [TRACK_DEPTH-1:0] track_valid_q,
    input feed_t [TRACK_DEPTH-1:0] track_feed_q,
    input logic [TRACK_PTR_W-1:0] track_head_q,
    input logic [TRACK_PTR_W-1:0] track_tail_q
);

  // properties on reset values start one edge into simulation, because a reset net that
  // starts low has no falling edge and its flops only clear at the first clock edge
  logic armed_q;
  initial armed_q = 1'b0;
  always @(posedge clk) armed_q <= 1'b1;


  localparam int BEATS_W = COUNT_W - 3;
  localparam int WIDE_W = COUNT_W + 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // record tracking
  logic out_fire;
  logic in_record_q;
  logic [BEATS_W-1:0] beats_q;
  jfh_out_user_t user_q;
  logic [BEATS_W-1:0] msg_last_beat;
  logic [KEEP_W-1:0] msg_last_keep;

  assign out_fire = out_app_tvalid && app_out_tready;
  assign msg_last_beat = BEATS_W'((out_app_tuser.length - 1'b1) >> 3);
  assign msg_last_keep = (out_app_tuser.length[2:0] == 3'd0) ? '1 :
      KEEP_W'((9'd1 << out_app_tuser.length[2:0]) - 9'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_record_q <= 1'b0;
      beats_q <= '0;
      user_q <= '0;
    end else if (out_fire) begin
      in_record_q <= !out_app_tlast;
      beats_q <= out_app_tlast ? '0 : beats_q + 1'b1;
      user_q <= out_app_tuser;
    end
  end

  // area bytes taken by the MSG records of the frame at the output
  logic [AREA_LEN_W-1:0] track_area_q[TRACK_DEPTH];
  logic track_frame_q[TRACK_DEPTH];
  logic [WIDE_W-1:0] area_used_q;
  logic [WIDE_W-1:0] area_need;
  logic msg_start;

  assign msg_start = out_app_tvalid && (out_app_tuser.kind == REC_MSG) && !in_record_q;
  assign area_need = area_used_q + WIDE_W'(out_app_tuser.length) + WIDE_W'(2);

  always_ff @(posedge clk) begin
    if (track_push) begin
      track_area_q[track_tail_q] <= (arb_out_ct_start && out_arb_idle) ?
          arb_out_ct_hdr.area_len : gb_out_hdr.area_len;
      track_frame_q[track_tail_q] <= ((arb_out_ct_start && out_arb_idle) ?
          arb_out_ct_hdr.kind : gb_out_hdr.kind) == SEG_FRAME;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      area_used_q <= '0;
    end else if (track_pop) begin
      area_used_q <= '0;
    end else if (msg_start && out_fire) begin
      area_used_q <= area_need;
    end
  end

  // output handshake
  a_out_valid_hold :
  assert property (out_app_tvalid && !app_out_tready |=> out_app_tvalid);

  a_out_stable :
  assert property (out_app_tvalid && !app_out_tready |=> $stable(
      out_app_tdata
  ) && $stable(
      out_app_tkeep
  ) && $stable(
      out_app_tlast
  ) && $stable(
      out_app_tuser
  ));

  a_out_reset_quiet :
  assert property (disable iff (1'b0) armed_q && !rst_n |-> !out_app_tvalid);

  a_reset_closed :
  assert property (disable iff (1'b0) armed_q && !rst_n |->
      !out_arb_idle && !out_gb_hdr_ready && !out_arb_ct_ready && !out_gb_word_ready);

  // record framing
  a_user_constant :
  assert property (out_app_tvalid && in_record_q |-> out_app_tuser == user_q);

  a_record_starts_kind :
  assert property (out_app_tvalid && in_record_q |-> out_app_tuser.kind == REC_MSG);

  a_msg_nonempty :
  assert property (out_app_tvalid && out_app_tuser.kind == REC_MSG |-> out_app_tuser.length != '0);

  a_msg_last :
  assert property (out_app_tvalid && out_app_tuser.kind == REC_MSG |->
      out_app_tlast == (beats_q == msg_last_beat));

  a_msg_keep :
  assert property (out_app_tvalid && out_app_tuser.kind == REC_MSG |->
      out_app_tkeep == (out_app_tlast ? msg_last_keep : '1));

  a_msg_flags :
  assert property (out_app_tvalid && out_app_tuser.kind == REC_MSG |->
      !out_app_tuser.good && !out_app_tuser.fcs_error && !out_app_tuser.framing_error &&
      !out_app_tuser.end_of_session);

  a_single_beat :
  assert property (out_app_tvalid && out_app_tuser.kind != REC_MSG |->
      out_app_tlast && out_app_tkeep == '1);

  a_end_word :
  assert property (out_app_tvalid && out_app_tuser.kind == REC_END |->
      out_app_tdata == '0 &&
      out_app_tuser.good == !(out_app_tuser.fcs_error || out_app_tuser.framing_error));

  a_gap_fields :
  assert property (out_app_tvalid && out_app_tuser.kind == REC_GAP |->
      out_app_tuser.length == '0 && out_app_tuser.timestamp == '0 && out_app_tuser.buffered &&
      !out_app_tuser.good && !out_app_tuser.end_of_session);

  a_ses_fields :
  assert property (out_app_tvalid && out_app_tuser.kind == REC_SES |->
      out_app_tuser.seq == '0 && out_app_tuser.length == '0 && out_app_tuser.timestamp == '0 &&
      out_app_tuser.buffered && !out_app_tuser.good);

  // a MSG record starts only for a message, with its length field, inside the IP total length
  a_msg_in_frame :
  assert property (msg_start |-> track_valid_q[track_head_q] && track_frame_q[track_head_q]);

  a_msg_in_area :
  assert property (msg_start |-> area_need <= WIDE_W'(track_area_q[track_head_q]));

  // cut-through channel
  a_ct_hdr :
  assert property (arb_out_ct_start |->
      arb_out_ct_hdr.kind == SEG_FRAME && !arb_out_ct_hdr.buffered);

  a_ct_word_hold :
  assert property (arb_out_ct_valid && !out_arb_ct_ready |=> arb_out_ct_valid && $stable(
      arb_out_ct_word
  ));

  // drain channel
  a_gb_yields :
  assert property (arb_out_ct_start |-> !out_gb_hdr_ready);

  a_gb_hdr_hold :
  assert property (gb_out_hdr_valid && !out_gb_hdr_ready |=> gb_out_hdr_valid && $stable(
      gb_out_hdr
  ));

  a_gb_hdr_buffered :
  assert property (gb_out_hdr_valid && gb_out_hdr.kind == SEG_FRAME |-> gb_out_hdr.buffered);

  a_gb_word_hold :
  assert property (gb_out_word_valid && !out_gb_word_ready |=> gb_out_word_valid && $stable(
      gb_out_word
  ));

  a_gb_word_good :
  assert property (gb_out_word_valid && gb_out_word.last |->
      !gb_out_word.status.fcs_error && !gb_out_word.status.framing_error);

  a_one_word_source :
  assert property (!(out_arb_ct_ready && out_gb_word_ready));

  // feed busy tracking
  a_track_room :
  assert property (track_push |-> !track_valid_q[track_tail_q]);

  a_track_pop_known :
  assert property (track_pop |-> track_valid_q[track_head_q]);

  a_track_pop_feed :
  assert property (track_pop |-> track_feed_q[track_head_q] == out_app_tuser.feed);

  a_track_busy_shown :
  assert property (out_app_tvalid |-> out_csr_feed_busy[out_app_tuser.feed]);

endmodule

bind jfh_out jfh_out_chk u_out_chk (.*);
/* verilator lint_on SYNCASYNCNET */
