module jfh_out_beat
  import jfh_pkg::*;
  import jfh_out_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  jfh_word_t [BUF_DEPTH-1:0] walk_beat_word,
    input  slot_t                     walk_beat_write_slot,
    input  slot_t                     walk_beat_walk_slot,
    output slot_t                     beat_walk_release_slot,

    input  logic          walk_beat_item_valid,
    input  jfh_out_item_t walk_beat_item,
    output logic          beat_walk_item_pop,
    input  logic          walk_beat_seg_valid,
    input  jfh_out_seg_t  walk_beat_seg,
    output logic          beat_walk_seg_pop,

    output logic          [WORD_W-1:0] out_app_tdata,
    output logic          [KEEP_W-1:0] out_app_tkeep,
    output logic                       out_app_tlast,
    output jfh_out_user_t              out_app_tuser,
    output logic                       out_app_tvalid,
    input  logic                       app_out_tready
);

  localparam int BEAT_W = OFFSET_W + 1;

  slot_t release_slot_q;
  logic first_q;
  logic fresh_q;
  slot_t slot_q;
  logic [COUNT_W-1:0] remain_q;
  logic exhausted_q;
  seq_t seq_q;

  logic out_valid_q;
  logic [WORD_W-1:0] out_data_q;
  logic [KEEP_W-1:0] out_keep_q;
  logic out_last_q;
  jfh_out_user_t out_user_q;

  assign beat_walk_release_slot = release_slot_q;

  // current beat of the head message
  logic is_msg;
  slot_t cur_slot;
  slot_t next_slot;
  logic [COUNT_W-1:0] cur_remain;
  logic cur_exhausted;
  seq_t seg_seq;
  seq_t cur_seq;
  slot_t occupancy;
  logic avail0;
  logic avail1;
  logic [WORD_W-1:0] word0_data;
  logic word0_last;
  logic [WORD_W-1:0] word1_data;
  logic [BEAT_W-1:0] beat_bytes;
  logic beat_last;
  logic spill;
  logic data_ready;

  assign is_msg = walk_beat_item.kind == REC_MSG;
  assign cur_slot = first_q ? walk_beat_item.slot + slot_t'(walk_beat_item.next_word) : slot_q;
  assign next_slot = cur_slot + 1'b1;
  assign cur_remain = first_q ? walk_beat_item.length : remain_q;
  assign cur_exhausted = first_q ? walk_beat_item.empty : exhausted_q;
  assign seg_seq = walk_beat_seg.seq + seq_t'(walk_beat_seg.trim);
  assign cur_seq = fresh_q ? seg_seq : seq_q;
  assign occupancy = walk_beat_write_slot - release_slot_q;
  assign avail0 = (cur_slot - release_slot_q) < occupancy;
  assign avail1 = (next_slot - release_slot_q) < occupancy;
  assign word0_data = walk_beat_word[cur_slot[BUF_PTR_W-1:0]].data;
  assign word0_last = walk_beat_word[cur_slot[BUF_PTR_W-1:0]].last;
  assign word1_data = walk_beat_word[next_slot[BUF_PTR_W-1:0]].data;
  assign beat_last = cur_remain <= COUNT_W'(KEEP_W);
  assign beat_bytes = beat_last ? BEAT_W'(cur_remain) : BEAT_W'(KEEP_W);
  assign spill = (BEAT_W'(walk_beat_item.offset) + beat_bytes) > BEAT_W'(KEEP_W);
  assign data_ready = cur_exhausted || (avail0 && (!spill || word0_last || avail1));

  // realign
  logic [2*WORD_W-1:0] window;
  logic [  KEEP_W-1:0] msg_keep;
  logic [  WORD_W-1:0] msg_data;

  always_comb begin
    window = {(word0_last ? '0 : word1_data), word0_data};
    window = window >> (8 * walk_beat_item.offset);
    for (int i = 0; i < KEEP_W; i++) begin
      msg_keep[i] = BEAT_W'(i) < beat_bytes;
      msg_data[8*i+:8] = (msg_keep[i] && !cur_exhausted) ? window[8*i+:8] : 8'h00;
    end
  end

  // beat select
  logic beat_valid;
  logic beat_fire;
  logic out_free;
  logic [WORD_W-1:0] beat_data;
  logic [KEEP_W-1:0] beat_keep;
  logic beat_tlast;
  jfh_out_user_t beat_user;

  assign out_free = !out_valid_q || app_out_tready;
  assign beat_valid = walk_beat_item_valid && walk_beat_seg_valid && (!is_msg || data_ready);
  assign beat_fire = beat_valid && out_free;
  assign beat_walk_item_pop = beat_fire && (!is_msg || beat_last);
  assign beat_walk_seg_pop = beat_fire && !is_msg;

  always_comb begin
    beat_data = '0;
    beat_keep = '1;
    beat_tlast = 1'b1;
    beat_user = '0;
    beat_user.kind = walk_beat_item.kind;
    beat_user.feed = walk_beat_seg.feed;
    beat_user.buffered = walk_beat_seg.buffered;
    case (walk_beat_item.kind)
      REC_MSG: begin
        beat_data = msg_data;
        beat_keep = msg_keep;
        beat_tlast = beat_last;
        beat_user.seq = cur_seq;
        beat_user.length = walk_beat_item.length;
        beat_user.timestamp = walk_beat_seg.aux;
      end
      REC_END: begin
        beat_user.seq = seg_seq;
        beat_user.length = walk_beat_item.length;
        beat_user.timestamp = walk_beat_seg.aux;
        beat_user.good = !walk_beat_item.status.fcs_error && !walk_beat_item.status.framing_error;
        beat_user.fcs_error = walk_beat_item.status.fcs_error;
        beat_user.framing_error = walk_beat_item.status.framing_error;
        beat_user.end_of_session = walk_beat_item.status.end_of_session;
      end
      default: begin
        beat_data = walk_beat_seg.aux;
        beat_user.seq = seg_seq;
      end
    endcase
  end

  // release point of the word window
  slot_t release_next;

  always_comb begin
    release_next = release_slot_q;
    if (!walk_beat_item_valid) begin
      release_next = walk_beat_walk_slot;
    end else if (!is_msg) begin
      release_next = walk_beat_item.slot;
    end else if (beat_fire) begin
      if (cur_exhausted) begin
        release_next = release_slot_q;
      end else if (word0_last) begin
        release_next = cur_slot;
      end else if (beat_last) begin
        release_next = spill ? next_slot : cur_slot;
      end else begin
        release_next = next_slot;
      end
    end else if (first_q) begin
      release_next = walk_beat_item.slot;
    end
  end

  // beat state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_slot_q <= '0;
      first_q <= 1'b1;
      fresh_q <= 1'b1;
      slot_q <= '0;
      remain_q <= '0;
      exhausted_q <= 1'b0;
      seq_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      release_slot_q <= release_next;

      if (beat_fire && is_msg) begin
        first_q <= beat_last;
        slot_q <= next_slot;
        remain_q <= cur_remain - COUNT_W'(KEEP_W);
        exhausted_q <= cur_exhausted || word0_last;
      end

      if (beat_fire && is_msg && beat_last) begin
        seq_q <= cur_seq + 1'b1;
      end
      if (beat_walk_item_pop) begin
        fresh_q <= !is_msg;
      end

      if (beat_fire) begin
        out_valid_q <= 1'b1;
      end else if (app_out_tready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // output register, data only
  always_ff @(posedge clk) begin
    if (beat_fire) begin
      out_data_q <= beat_data;
      out_keep_q <= beat_keep;
      out_last_q <= beat_tlast;
      out_user_q <= beat_user;
    end
  end

  assign out_app_tdata  = out_data_q;
  assign out_app_tkeep  = out_keep_q;
  assign out_app_tlast  = out_last_q;
  assign out_app_tuser  = out_user_q;
  assign out_app_tvalid = out_valid_q;

endmodule
