module jfh_gapbuf_emit
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        merge_emit_token_valid,
    input  token_t                      merge_emit_token,
    output logic                        emit_merge_token_ready,
    output logic   [DR_TOKEN_PTR_W-1:0] emit_merge_token_tail,
    input  logic                        merge_emit_walk_done,
    input  logic   [DR_TOKEN_PTR_W-1:0] merge_emit_walk_token,
    input  logic   [      AREA_LEN_W:0] merge_emit_walk_start_word,
    input  logic   [               2:0] merge_emit_walk_start_byte,
    input  logic                        merge_emit_row_valid,
    input  logic   [         ROW_W-1:0] merge_emit_row,
    output logic                        emit_merge_row_ready,
    input  logic                        merge_emit_skip_valid,
    input  feed_t                       merge_emit_skip_feed,
    output logic                        emit_merge_skip_ready,

    output logic      [NFEEDS-1:0] drain_feed_output,
    output logic                   drain_feed_dset_valid,
    output jfh_dset_t              drain_feed_dset,
    output logic                   drain_feed_loss_done,
    output feed_t                  drain_feed_loss_done_feed,

    output logic         gb_arb_drained_valid,
    output feed_t        gb_arb_drained_feed,
    output logic         gb_out_hdr_valid,
    output jfh_seg_hdr_t gb_out_hdr,
    input  logic         out_gb_hdr_ready,
    output logic         gb_out_word_valid,
    output jfh_word_t    gb_out_word,
    input  logic         out_gb_word_ready
);

  localparam int OUTQ_COUNT_W = $clog2(DR_OUT_ROWS + 1);
  localparam int SKIPQ_DEPTH = 4;
  localparam int SKIPQ_COUNT_W = $clog2(SKIPQ_DEPTH + 1);

  typedef enum logic {
    E_HDR,
    E_WORDS
  } emitter_e;

  logic outq_valid;
  logic [ROW_W-1:0] outq_out;
  logic outq_pop;
  logic [OUTQ_COUNT_W-1:0] outq_count;
  token_t [DR_TOKENS-1:0] token_entry_q;
  logic [DR_TOKENS-1:0] token_entry_valid_q;
  logic [DR_TOKEN_PTR_W-1:0] token_head_q;
  logic [DR_TOKEN_PTR_W-1:0] token_tail_q;
  logic token_valid;
  token_t head_token_q;
  token_t head_stay;
  token_t head_advance;
  logic [DR_TOKEN_PTR_W-1:0] token_head_next;
  logic token_pop;
  emitter_e emitter_q;
  logic [AREA_LEN_W:0] word_index_q;
  logic [1:0] slot_q;
  logic eos_q;
  logic hdr_take;
  logic [AREA_LEN_W:0] frame_words;
  logic [AREA_LEN_W:0] last_word_q;
  logic skip_valid;
  feed_t skip_feed;
  logic skip_pop;
  logic [SKIPQ_COUNT_W-1:0] skip_count;
  logic emit_drained;
  logic drained_valid_q;
  feed_t drained_feed_q;
  logic unused_counts;

  // queue levels are kept by the merger's checks of the ready signals
  assign unused_counts = ^{skip_count, outq_count};

  // token ring
  assign emit_merge_token_tail = token_tail_q;
  assign emit_merge_token_ready = !token_entry_valid_q[token_tail_q];
  assign token_valid = token_entry_valid_q[token_head_q];

  // The head token is kept in its own register, written as the ring entry would be, so that the
  // drain headers leave flops without the ring's read select. The pop, which arrives late with the
  // output's readies, picks between the present head and the next entry.
  assign token_head_next = DR_TOKEN_PTR_W'(token_head_q + 1'b1);
  always_comb begin
    head_stay = head_token_q;
    if (merge_emit_token_valid && (token_tail_q == token_head_q)) begin
      head_stay = merge_emit_token;
    end
    if (merge_emit_walk_done && (merge_emit_walk_token == token_head_q)) begin
      head_stay.walked = 1'b1;
      head_stay.start_word = merge_emit_walk_start_word;
      head_stay.start_byte = merge_emit_walk_start_byte;
    end
    head_advance = token_entry_q[token_head_next];
    if (merge_emit_token_valid && (token_tail_q == token_head_next)) begin
      head_advance = merge_emit_token;
    end
    if (merge_emit_walk_done && (merge_emit_walk_token == token_head_next)) begin
      head_advance.walked = 1'b1;
      head_advance.start_word = merge_emit_walk_start_word;
      head_advance.start_byte = merge_emit_walk_start_byte;
    end
  end

  always_ff @(posedge clk) begin
    head_token_q <= token_pop ? head_advance : head_stay;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_entry_valid_q <= '0;
      token_head_q <= '0;
      token_tail_q <= '0;
    end else begin
      if (merge_emit_token_valid) begin
        token_entry_valid_q[token_tail_q] <= 1'b1;
        token_tail_q <= token_tail_q + 1'b1;
      end
      if (token_pop) begin
        token_entry_valid_q[token_head_q] <= 1'b0;
        token_head_q <= token_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (merge_emit_token_valid) begin
      token_entry_q[token_tail_q] <= merge_emit_token;
    end
    if (merge_emit_walk_done) begin
      token_entry_q[merge_emit_walk_token].walked <= 1'b1;
      token_entry_q[merge_emit_walk_token].start_word <= merge_emit_walk_start_word;
      token_entry_q[merge_emit_walk_token].start_byte <= merge_emit_walk_start_byte;
    end
  end

  // records of a feed not yet handed over keep the feed busy
  always_comb begin
    drain_feed_output = '0;
    for (int t = 0; t < DR_TOKENS; t++) begin
      if (token_entry_valid_q[t]) begin
        drain_feed_output[token_entry_q[t].feed] = 1'b1;
      end
    end
  end

  jfh_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(DR_OUT_ROWS)
  ) u_out_rows (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(merge_emit_row_valid),
      .in_ready(emit_merge_row_ready),
      .in_data(merge_emit_row),
      .out_valid(outq_valid),
      .out_ready(outq_pop),
      .out_data(outq_out),
      .count(outq_count)
  );

  // the drain point moves as each record is handed over
  assign drain_feed_dset_valid = hdr_take && head_token_q.set_point;
  assign drain_feed_dset = '{
          feed: head_token_q.feed,
          epoch: head_token_q.point_epoch,
          seq: head_token_q.point
      };

  // skipped frames are reported between handovers
  jfh_fifo #(
      .WIDTH(FEED_W),
      .DEPTH(SKIPQ_DEPTH)
  ) u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(merge_emit_skip_valid),
      .in_ready(emit_merge_skip_ready),
      .in_data(merge_emit_skip_feed),
      .out_valid(skip_valid),
      .out_ready(skip_pop),
      .out_data(skip_feed),
      .count(skip_count)
  );

  // emitter
  assign frame_words = area_words(head_token_q.area_len);

  always_comb begin
    gb_out_hdr_valid = 1'b0;
    gb_out_hdr = '0;
    gb_out_hdr.kind = head_token_q.kind;
    gb_out_hdr.feed = head_token_q.feed;
    gb_out_hdr.seq = head_token_q.seq;
    gb_out_hdr.value = head_token_q.value;
    gb_out_hdr.buffered = 1'b1;
    if (head_token_q.kind == SEG_FRAME) begin
      gb_out_hdr.count = head_token_q.count;
      gb_out_hdr.trim = head_token_q.trim;
      gb_out_hdr.area_len = head_token_q.area_len;
      gb_out_hdr.timestamp = head_token_q.timestamp;
      gb_out_hdr.value = '0;
      gb_out_hdr.value[0+:AREA_LEN_W+1] = head_token_q.start_word;
      gb_out_hdr.value[START_BYTE_LSB+:3] = head_token_q.start_byte;
    end
    if (emitter_q == E_HDR && token_valid) begin
      gb_out_hdr_valid = (head_token_q.kind != SEG_FRAME) || (outq_valid && head_token_q.walked);
    end
  end

  assign hdr_take = gb_out_hdr_valid && out_gb_hdr_ready;

  always_comb begin
    gb_out_word_valid  = (emitter_q == E_WORDS) && outq_valid;
    gb_out_word.data   = outq_out[slot_q*WORD_W+:WORD_W];
    gb_out_word.last   = (word_index_q == last_word_q);
    gb_out_word.status = '{fcs_error: 1'b0, framing_error: 1'b0, end_of_session: eos_q};
  end

  always_comb begin
    token_pop = 1'b0;
    outq_pop  = 1'b0;
    if (emitter_q == E_HDR && hdr_take && head_token_q.kind != SEG_FRAME) begin
      token_pop = 1'b1;
    end
    if (gb_out_word_valid && out_gb_word_ready) begin
      outq_pop  = (slot_q == 2'd3) || gb_out_word.last;
      token_pop = gb_out_word.last;
    end
  end

  assign drain_feed_loss_done = (emitter_q == E_HDR) && hdr_take &&
      (head_token_q.kind == SEG_GAP) && head_token_q.loss;
  assign drain_feed_loss_done_feed = head_token_q.feed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitter_q <= E_HDR;
      word_index_q <= '0;
      slot_q <= 2'd2;
    end else begin
      case (emitter_q)
        E_HDR: begin
          if (hdr_take && head_token_q.kind == SEG_FRAME) begin
            emitter_q <= E_WORDS;
            word_index_q <= head_token_q.start_word;
            slot_q <= 2'(head_token_q.start_word + 2'd2);
          end
        end
        E_WORDS: begin
          if (gb_out_word_valid && out_gb_word_ready) begin
            word_index_q <= word_index_q + 1'b1;
            slot_q <= slot_q + 2'd1;
            if (gb_out_word.last) begin
              emitter_q <= E_HDR;
            end
          end
        end
        default: emitter_q <= E_HDR;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (emitter_q == E_HDR && hdr_take && head_token_q.kind == SEG_FRAME) begin
      eos_q <= head_token_q.end_of_session;
      last_word_q <= frame_words - 1'b1;
    end
  end

  // drained reports, one a cycle
  assign emit_drained = (emitter_q == E_HDR) && hdr_take && (head_token_q.kind == SEG_FRAME);
  assign skip_pop = skip_valid && !emit_drained;

  // the feed is reset too, because at two feeds it is a single-bit output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_valid_q <= 1'b0;
      drained_feed_q  <= '0;
    end else begin
      drained_valid_q <= emit_drained || skip_valid;
      if (emit_drained) begin
        drained_feed_q <= head_token_q.feed;
      end else if (skip_valid) begin
        drained_feed_q <= skip_feed;
      end
    end
  end

  assign gb_arb_drained_valid = drained_valid_q;
  assign gb_arb_drained_feed  = drained_feed_q;

endmodule
