module jfh_out_walk
  import jfh_pkg::*;
  import jfh_out_pkg::*;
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

    output jfh_word_t [BUF_DEPTH-1:0] walk_beat_word,
    output slot_t                     walk_beat_write_slot,
    output slot_t                     walk_beat_walk_slot,
    input  slot_t                     beat_walk_release_slot,

    output logic          walk_beat_item_valid,
    output jfh_out_item_t walk_beat_item,
    input  logic          beat_walk_item_ready,
    output logic          walk_beat_seg_valid,
    output jfh_out_seg_t  walk_beat_seg,
    input  logic          beat_walk_seg_ready
);

  typedef enum logic [1:0] {
    WALK_IDLE  = 2'd0,
    WALK_FRAME = 2'd1,
    WALK_END   = 2'd2
  } walk_state_e;

  walk_state_e walk_state_q;
  walk_state_e walk_state_next;

  jfh_word_t [BUF_DEPTH-1:0] word_q;
  slot_t write_slot_q;
  slot_t walk_slot_q;
  logic in_open_q;
  logic in_ct_q;
  logic run_q;

  logic [POS_W-1:0] field_pos_q;
  logic [POS_W-1:0] area_pos_q;
  logic [COUNT_W-1:0] index_q;
  logic [COUNT_W-1:0] trim_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] msgs_q;
  logic done_q;
  logic error_q;
  jfh_status_t status_q;
  logic [7:0] prev_byte_q;

  // header intake
  logic ct_take;
  logic gb_take;
  logic hdr_take;
  logic frame_take;
  jfh_seg_hdr_t hdr;
  logic [AREA_LEN_W:0] gb_start_word;
  logic [2:0] gb_start_byte;

  // run_q keeps both header channels closed while the lane is in reset. A frame header is also
  // taken in the cycle the previous END record is queued, but a GAP or SES record would need the
  // same queue slot, so those wait for the idle state.
  assign out_arb_idle = run_q && ((walk_state_q == WALK_IDLE) || (walk_state_q == WALK_END)) &&
      beat_walk_seg_ready && beat_walk_item_ready;
  assign out_gb_hdr_ready = out_arb_idle && !arb_out_ct_start &&
      ((walk_state_q == WALK_IDLE) || (gb_out_hdr.kind == SEG_FRAME));
  assign ct_take = arb_out_ct_start && out_arb_idle;
  assign gb_take = gb_out_hdr_valid && out_gb_hdr_ready;
  assign hdr_take = ct_take || gb_take;
  assign hdr = ct_take ? arb_out_ct_hdr : gb_out_hdr;
  assign frame_take = hdr_take && (hdr.kind == SEG_FRAME);
  assign gb_start_word = gb_out_hdr.value[AREA_LEN_W:0];
  assign gb_start_byte = gb_out_hdr.value[16+:3];

  always_comb begin
    walk_beat_seg_valid = hdr_take;
    walk_beat_seg.feed = hdr.feed;
    walk_beat_seg.buffered = 1'b1;
    walk_beat_seg.seq = hdr.seq;
    walk_beat_seg.trim = '0;
    walk_beat_seg.aux = hdr.value;
    case (hdr.kind)
      SEG_FRAME: begin
        walk_beat_seg.trim = hdr.trim;
        walk_beat_seg.aux = hdr.timestamp;
        walk_beat_seg.buffered = hdr.buffered;
      end
      SEG_SES: walk_beat_seg.seq = '0;
      default: ;
    endcase
  end

  // word intake
  logic in_ct;
  logic in_open;
  logic in_space;
  logic in_valid;
  logic in_fire;
  jfh_word_t in_word;

  assign in_ct = frame_take ? ct_take : in_ct_q;
  assign in_open = frame_take || in_open_q;
  assign in_space = (write_slot_q - beat_walk_release_slot) != slot_t'(BUF_DEPTH);
  assign in_valid = in_ct ? arb_out_ct_valid : gb_out_word_valid;
  assign in_word = in_ct ? arb_out_ct_word : gb_out_word;
  assign in_fire = in_open && in_space && in_valid;
  assign out_arb_ct_ready = in_open && in_space && in_ct;
  assign out_gb_word_ready = in_open && in_space && !in_ct;

  assign walk_beat_word = word_q;
  assign walk_beat_write_slot = write_slot_q;
  assign walk_beat_walk_slot = walk_slot_q;

  // current word of the walk
  logic word_buffered;
  logic word_avail;
  jfh_word_t word;
  logic [8*(KEEP_W+1)-1:0] bytes;

  // a frame's header is never walked in the cycle it is taken, so the bypass can use the open channel
  logic walk_in_fire;
  jfh_word_t walk_in_word;

  assign walk_in_fire = in_open_q && in_space && (in_ct_q ? arb_out_ct_valid : gb_out_word_valid);
  assign walk_in_word = in_ct_q ? arb_out_ct_word : gb_out_word;
  assign word_buffered = walk_slot_q != write_slot_q;
  assign word_avail = word_buffered || walk_in_fire;
  assign word = word_buffered ? word_q[walk_slot_q[BUF_PTR_W-1:0]] : walk_in_word;
  assign bytes = {word.data, prev_byte_q};

  // length fields of this word
  logic [FIELDS_PER_WORD-1:0] field_skip;
  logic [FIELDS_PER_WORD-1:0] field_over;
  logic [FIELDS_PER_WORD:0][WIDE_W-1:0] field_pos;
  logic [FIELDS_PER_WORD-1:0][COUNT_W-1:0] field_len;
  logic [FIELDS_PER_WORD-1:0] field_bad;

  always_comb begin
    for (int i = 0; i < FIELDS_PER_WORD; i++) begin
      field_skip[i] = (WIDE_W'(index_q) + WIDE_W'(i)) < WIDE_W'(trim_q);
      field_over[i] = (WIDE_W'(index_q) + WIDE_W'(i)) >= WIDE_W'(count_q);
    end
  end

  assign field_pos[0] = WIDE_W'(field_pos_q);

  for (genvar i = 0; i < FIELDS_PER_WORD; i++) begin : g_field
    logic [2:0] at;

    assign at = field_pos[i][2:0];
    assign field_len[i] = {bytes[8*at+:8], bytes[8*(at+1)+:8]};
    assign field_pos[i+1] = WIDE_W'(at) + WIDE_W'(2) + WIDE_W'(field_len[i]);
    assign field_bad[i] = (field_len[i] == '0) || (field_pos[i+1] > WIDE_W'(area_pos_q)) ||
        field_over[i];
  end

  // walk step
  logic walk_active;
  logic step_go;
  logic step_advance;
  logic step_push;
  logic step_done;
  logic step_error;
  logic [POS_W-1:0] step_pos;
  logic [1:0] step_used;
  jfh_out_item_t msg_item;
  logic end_push;
  jfh_out_item_t end_item;

  assign walk_active = walk_state_q == WALK_FRAME;

  always_comb begin
    step_go = walk_active && word_avail && !done_q;
    step_advance = walk_active && word_avail && done_q;
    step_push = 1'b0;
    step_done = done_q;
    step_error = error_q;
    step_pos = field_pos_q;
    step_used = '0;
    msg_item = '0;
    msg_item.kind = REC_MSG;
    msg_item.slot = walk_slot_q;

    for (int i = 0; i < FIELDS_PER_WORD; i++) begin
      if (step_go) begin
        if (field_pos[i] >= WIDE_W'(KEEP_W)) begin
          step_pos = POS_W'(field_pos[i]);
          step_advance = 1'b1;
          step_go = 1'b0;
        end else if (field_pos[i] >= WIDE_W'(area_pos_q)) begin
          step_pos = POS_W'(field_pos[i]);
          step_done = 1'b1;
          step_advance = 1'b1;
          step_go = 1'b0;
        end else if (field_bad[i]) begin
          step_done = 1'b1;
          step_error = 1'b1;
          step_advance = 1'b1;
          step_go = 1'b0;
        end else if (field_skip[i]) begin
          step_pos  = POS_W'(field_pos[i+1]);
          step_used = step_used + 2'd1;
        end else if (!beat_walk_item_ready) begin
          step_pos = POS_W'(field_pos[i]);
          step_go  = 1'b0;
        end else begin
          step_push = 1'b1;
          step_pos = POS_W'(field_pos[i+1]);
          step_used = step_used + 2'd1;
          step_advance = field_pos[i+1] >= WIDE_W'(KEEP_W);
          step_go = 1'b0;
          msg_item.next_word = field_pos[i][2:0] == 3'd7;
          msg_item.offset = field_pos[i][2:0] + 3'd1;
          msg_item.length = field_len[i];
          // a cut frame can end right after a length field, and its message is then all zeros
          msg_item.empty = word.last && (field_pos[i][2:0] == 3'd7);
        end
      end
    end

    // three fields skipped, the next one lies past this word
    if (step_go) begin
      step_advance = 1'b1;
    end
  end

  // positions now count from the byte before the word after the last one, so an area that was
  // delivered whole ends at 1 or below
  logic area_short;

  assign area_short = $signed(area_pos_q) > $signed(POS_W'(1));

  // end record
  always_comb begin
    end_push = (walk_state_q == WALK_END) && beat_walk_item_ready;
    end_item = '0;
    end_item.kind = REC_END;
    end_item.slot = walk_slot_q;
    end_item.length = msgs_q;
    end_item.status.fcs_error = status_q.fcs_error;
    end_item.status.end_of_session = status_q.end_of_session;
    end_item.status.framing_error = status_q.framing_error || error_q ||
        (field_pos_q != area_pos_q) || (index_q != count_q) || area_short;
  end

  always_comb begin
    walk_beat_item_valid = 1'b0;
    walk_beat_item = msg_item;
    if (hdr_take && (hdr.kind != SEG_FRAME)) begin
      walk_beat_item_valid = 1'b1;
      walk_beat_item = '0;
      walk_beat_item.kind = (hdr.kind == SEG_GAP) ? REC_GAP : REC_SES;
      walk_beat_item.slot = walk_slot_q;
    end else if (end_push) begin
      walk_beat_item_valid = 1'b1;
      walk_beat_item = end_item;
    end else if (step_push) begin
      walk_beat_item_valid = 1'b1;
    end
  end

  always_comb begin
    walk_state_next = walk_state_q;
    if (frame_take) begin
      walk_state_next = WALK_FRAME;
    end else if (walk_active && step_advance && word.last) begin
      walk_state_next = WALK_END;
    end else if (end_push) begin
      walk_state_next = WALK_IDLE;
    end
  end

  // control state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      walk_state_q <= WALK_IDLE;
      write_slot_q <= '0;
      walk_slot_q <= '0;
      in_open_q <= 1'b0;
      in_ct_q <= 1'b0;
      field_pos_q <= '0;
      area_pos_q <= '0;
      index_q <= '0;
      trim_q <= '0;
      count_q <= '0;
      msgs_q <= '0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      status_q <= '0;
    end else begin
      run_q <= 1'b1;
      walk_state_q <= walk_state_next;

      if (in_fire) begin
        write_slot_q <= write_slot_q + 1'b1;
      end
      if (frame_take || in_fire) begin
        in_open_q <= !(in_fire && in_word.last);
      end
      if (frame_take) begin
        in_ct_q <= ct_take;
        trim_q <= hdr.trim;
        count_q <= hdr.count;
        index_q <= '0;
        msgs_q <= '0;
        done_q <= 1'b0;
        error_q <= 1'b0;
        // the first length is byte 6 of area word 0, and positions count from the byte before
        field_pos_q <= POS_W'(7);
        area_pos_q <= POS_W'(hdr.area_len) + POS_W'(7);
        // a drained frame arrives with its trimmed messages already passed over, starting at
        // the area word and byte of the first kept length
        if (!ct_take) begin
          index_q <= hdr.trim;
          field_pos_q <= POS_W'(gb_start_byte) + POS_W'(1);
          area_pos_q <= POS_W'(hdr.area_len) + POS_W'(7) - (POS_W'(gb_start_word) << 3);
        end
      end else if (walk_active) begin
        index_q <= index_q + COUNT_W'(step_used);
        msgs_q  <= msgs_q + COUNT_W'(step_push);
        done_q  <= step_done;
        error_q <= step_error;
        if (step_advance) begin
          field_pos_q <= step_pos - POS_W'(KEEP_W);
          area_pos_q  <= area_pos_q - POS_W'(KEEP_W);
        end else begin
          field_pos_q <= step_pos;
        end
      end

      if (walk_active && step_advance) begin
        walk_slot_q <= walk_slot_q + 1'b1;
        if (word.last) begin
          status_q <= word.status;
        end
      end
    end
  end

  // word window and the byte a straddling length field needs, data only
  always_ff @(posedge clk) begin
    if (in_fire) begin
      word_q[write_slot_q[BUF_PTR_W-1:0]] <= in_word;
    end
    if (walk_active && step_advance) begin
      prev_byte_q <= word.data[WORD_W-1-:8];
    end
  end

endmodule
