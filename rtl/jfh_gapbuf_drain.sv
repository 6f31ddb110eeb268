module jfh_gapbuf_drain
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
#(
    parameter int TAG_W = 2
) (
    input logic clk,
    input logic rst_n,

    input act_t     [NFEEDS-1:0]      feed_drain_act,
    input list_t    [NFEEDS-1:0][1:0] list_drain_state,
    input seq_t     [NFEEDS-1:0]      feed_drain_point,
    input logic     [NFEEDS-1:0]      feed_drain_epoch,
    input session_t [NFEEDS-1:0]      feed_drain_session,

    output logic      drain_feed_serving,
    output feed_t     drain_feed_serving_feed,
    output logic      drain_feed_dset_valid,
    output jfh_dset_t drain_feed_dset,
    output logic      drain_feed_loss_issued,
    output logic      drain_feed_loss_done,
    output feed_t     drain_feed_loss_done_feed,
    output logic      drain_feed_mode_done,
    output logic      drain_list_head_valid,
    output jfh_list_e drain_list_head_list,
    output pos_t      drain_list_head_pos,
    output logic      drain_list_cache_valid,
    output jfh_list_e drain_list_cache_list,
    output head_t     drain_list_cache,

    output logic                  drain_store_read_valid,
    output logic [ROW_ADDR_W-1:0] drain_store_read_row,
    output logic [     TAG_W-1:0] drain_store_read_tag,
    input  logic                  store_drain_read_grant,
    input  logic                  store_drain_data_valid,
    input  logic [     TAG_W-1:0] store_drain_data_tag,
    input  logic [     ROW_W-1:0] store_drain_data,

    output logic              drain_link_valid,
    output logic [PAGE_W-1:0] drain_link_page,
    input  logic              link_drain_grant,
    input  logic              link_drain_data_valid,
    input  logic [PAGE_W-1:0] link_drain_next,

    output logic               drain_release_valid,
    output logic  [PAGE_W-1:0] drain_release_page,
    output logic               drain_release_counted,
    output feed_t              drain_release_feed,
    input  logic               release_drain_ready,
    output logic               drain_rsv_release_valid,

    output logic         gb_arb_drained_valid,
    output feed_t        gb_arb_drained_feed,
    output logic         gb_out_hdr_valid,
    output jfh_seg_hdr_t gb_out_hdr,
    input  logic         out_gb_hdr_ready,
    output logic         gb_out_word_valid,
    output jfh_word_t    gb_out_word,
    input  logic         out_gb_word_ready
);

  localparam int RR_W = FEED_W;
  localparam int ROWQ_COUNT_W = $clog2(DR_PREFETCH_ROWS + 1);
  localparam int TOKQ_COUNT_W = $clog2(DR_TOKENS + 1);
  localparam int INFLIGHT_W = $clog2(DR_PREFETCH_ROWS + 1);
  localparam int TOKEN_W = $bits(token_t);
  localparam int RELQ_COUNT_W = $clog2(3);
  localparam int RELQ_W = PAGE_W + FEED_W + 1;
  localparam int SKIPQ_COUNT_W = $clog2(5);

  typedef enum logic [2:0] {
    R_SELECT,
    R_ACT,
    R_ROWS,
    R_ADVANCE,
    R_LINK,
    R_END,
    R_PEEK,
    R_PEEK_WAIT
  } reader_e;

  typedef enum logic {
    E_HDR,
    E_WORDS
  } emitter_e;

  reader_e reader_q;
  reader_e link_return_q;
  logic link_wait_q;
  logic link_have_q;
  logic [PAGE_W-1:0] link_next_q;
  logic link_done;
  logic [RR_W-1:0] rr_q;
  feed_t feed_q;
  act_t act_q;
  list_t list_q;
  pos_t cursor_q;
  logic [FRAME_ROWS_W-1:0] rows_left_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  emitter_e emitter_q;
  logic [AREA_LEN_W:0] word_index_q;
  logic [1:0] slot_q;
  logic eos_q;
  logic drained_valid_q;
  feed_t drained_feed_q;

  logic [NFEEDS-1:0] candidates;
  logic pick_valid;
  feed_t pick;
  logic token_push;
  token_t token_in;
  logic token_ready;
  logic token_valid;
  token_t token_out;
  logic token_pop;
  logic [TOKQ_COUNT_W-1:0] token_count;
  logic row_push;
  logic row_ready;
  logic row_valid;
  logic [ROW_W-1:0] row_out;
  logic row_pop;
  logic [ROWQ_COUNT_W-1:0] row_count;
  logic data_return;
  logic peek_return;
  logic data_grant;
  logic room;
  logic release_push;
  logic release_ready;
  logic [RELQ_W-1:0] release_out;
  logic [RELQ_COUNT_W-1:0] release_count;
  logic skip_push;
  logic skip_ready;
  logic skip_valid;
  feed_t skip_feed;
  logic skip_pop;
  logic [SKIPQ_COUNT_W-1:0] skip_count;
  logic hdr_take;
  logic emit_drained;
  logic [AREA_LEN_W:0] frame_words;
  logic [AREA_LEN_W-1:0] token_area_len;
  logic act_blocked;
  pos_t live_tail;

  // feed choice, round robin over feeds with an action
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      candidates[f] = (feed_drain_act[f].kind != ACT_NONE);
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int k = 0; k < NFEEDS; k++) begin
      int f;
      f = (int'(rr_q) + k) % NFEEDS;
      if (!pick_valid && candidates[f]) begin
        pick_valid = 1'b1;
        pick = feed_t'(f);
      end
    end
  end

  assign room = (32'(row_count) + 32'(inflight_q)) < DR_PREFETCH_ROWS;
  assign data_return = store_drain_data_valid && !store_drain_data_tag[1];
  assign peek_return = store_drain_data_valid && store_drain_data_tag[1];
  assign live_tail = list_drain_state[feed_q][act_q.list].tail;

  // tokens need space before the action is taken
  assign act_blocked = (reader_q == R_ACT) && (
      ((act_q.kind == ACT_FRAME || act_q.kind == ACT_GAP || act_q.kind == ACT_SES) &&
        !token_ready) || ((act_q.kind == ACT_SKIP) && !act_q.silent && !skip_ready));

  // store and link requests
  always_comb begin
    drain_store_read_valid = 1'b0;
    drain_store_read_row = row_addr(cursor_q);
    drain_store_read_tag = '0;
    drain_link_valid = 1'b0;
    drain_link_page = cursor_q.page;
    case (reader_q)
      R_ROWS: begin
        drain_store_read_valid = (rows_left_q != '0) &&
            (cursor_q.row != POS_ROW_W'(PAGE_ROWS)) && room;
      end
      R_PEEK: begin
        drain_store_read_valid = (cursor_q.row != POS_ROW_W'(PAGE_ROWS));
        drain_store_read_tag   = {1'b1, act_q.list};
      end
      R_LINK: begin
        drain_link_valid = !link_wait_q && !link_have_q;
      end
      default: ;
    endcase
  end

  assign data_grant = (reader_q == R_ROWS) && store_drain_read_grant;

  // reader
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_q <= R_SELECT;
      link_return_q <= R_SELECT;
      link_wait_q <= 1'b0;
      link_have_q <= 1'b0;
      rr_q <= '0;
      inflight_q <= '0;
    end else begin
      if (data_grant != data_return) begin
        inflight_q <= data_grant ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
      case (reader_q)
        R_SELECT: begin
          if (pick_valid) begin
            rr_q <= (32'(pick) == NFEEDS - 1) ? '0 : RR_W'(pick + 1'b1);
            reader_q <= R_ACT;
          end
        end
        R_ACT: begin
          if (!act_blocked) begin
            case (act_q.kind)
              ACT_FRAME: reader_q <= R_ROWS;
              ACT_SKIP:  reader_q <= R_ADVANCE;
              ACT_FETCH: reader_q <= R_PEEK;
              default:   reader_q <= R_SELECT;
            endcase
          end
        end
        R_ROWS: begin
          if (rows_left_q == '0) begin
            reader_q <= R_END;
          end else if (cursor_q.row == POS_ROW_W'(PAGE_ROWS)) begin
            link_return_q <= R_ROWS;
            reader_q <= R_LINK;
          end
        end
        R_ADVANCE: begin
          if (rows_left_q == '0) begin
            reader_q <= R_END;
          end else if (cursor_q.row == POS_ROW_W'(PAGE_ROWS)) begin
            link_return_q <= R_ADVANCE;
            reader_q <= R_LINK;
          end
        end
        R_LINK: begin
          if (link_drain_grant) begin
            link_wait_q <= 1'b1;
          end
          if (link_wait_q && link_drain_data_valid) begin
            link_wait_q <= 1'b0;
            link_have_q <= 1'b1;
          end
          if (link_done) begin
            link_have_q <= 1'b0;
            reader_q <= link_return_q;
          end
        end
        R_END: begin
          reader_q <= (cursor_q == live_tail) ? R_SELECT : R_PEEK;
        end
        R_PEEK: begin
          if (cursor_q.row == POS_ROW_W'(PAGE_ROWS)) begin
            link_return_q <= R_PEEK;
            reader_q <= R_LINK;
          end else if (store_drain_read_grant) begin
            reader_q <= R_PEEK_WAIT;
          end
        end
        R_PEEK_WAIT: begin
          if (peek_return) begin
            reader_q <= R_SELECT;
          end
        end
        default: reader_q <= R_SELECT;
      endcase
    end
  end

  // action snapshot and cursor
  always_ff @(posedge clk) begin
    if (reader_q == R_SELECT && pick_valid) begin
      feed_q <= pick;
      act_q  <= feed_drain_act[pick];
      list_q <= list_drain_state[pick][feed_drain_act[pick].list];
    end
    if (reader_q == R_ACT) begin
      cursor_q <= list_q.head;
      rows_left_q <= frame_rows(list_q.cache.count, list_q.cache.area_len);
    end
    if (data_grant) begin
      cursor_q.row <= cursor_q.row + 1'b1;
      rows_left_q  <= rows_left_q - 1'b1;
    end
    if (reader_q == R_ADVANCE && rows_left_q != '0 && cursor_q.row != POS_ROW_W'(PAGE_ROWS)) begin
      if (32'(rows_left_q) <= PAGE_ROWS - 32'(cursor_q.row)) begin
        cursor_q.row <= cursor_q.row + POS_ROW_W'(rows_left_q);
        rows_left_q  <= '0;
      end else begin
        cursor_q.row <= POS_ROW_W'(PAGE_ROWS);
        rows_left_q  <= rows_left_q - FRAME_ROWS_W'(POS_ROW_W'(PAGE_ROWS) - cursor_q.row);
      end
    end
    if (link_wait_q && link_drain_data_valid) begin
      link_next_q <= link_drain_next;
    end
    if (link_done) begin
      cursor_q <= '{page: link_next_q, row: '0};
    end
  end

  // events to the feed and list state
  assign drain_feed_serving = (reader_q != R_SELECT);
  assign drain_feed_serving_feed = feed_q;

  always_comb begin
    drain_feed_dset_valid = 1'b0;
    drain_feed_dset = '{feed: feed_q, epoch: feed_drain_epoch[feed_q], seq: act_q.target};
    drain_feed_loss_issued = 1'b0;
    drain_feed_mode_done = 1'b0;
    if (reader_q == R_ACT && !act_blocked) begin
      case (act_q.kind)
        ACT_FRAME, ACT_GAP: begin
          drain_feed_dset_valid  = 1'b1;
          drain_feed_loss_issued = act_q.loss;
        end
        ACT_SES: begin
          drain_feed_dset_valid = 1'b1;
          drain_feed_dset.seq   = seq_t'(1);
          drain_feed_dset.epoch = !feed_drain_epoch[feed_q];
          drain_feed_mode_done  = 1'b1;
        end
        ACT_DONE: begin
          drain_feed_mode_done = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // the head moves at the end of a frame and again when a peek crosses a page
  assign link_done = (reader_q == R_LINK) && link_have_q && release_ready;
  assign drain_list_head_valid = (reader_q == R_END) || (link_done && (link_return_q == R_PEEK));
  assign drain_list_head_list = act_q.list;
  assign drain_list_head_pos = (reader_q == R_END) ? cursor_q : '{page: link_next_q, row: '0};

  assign drain_list_cache_valid = (reader_q == R_PEEK_WAIT) && peek_return;
  assign drain_list_cache_list = jfh_list_e'(store_drain_data_tag[0]);
  assign drain_list_cache = '{
          seq: seq_t'(store_drain_data[0+:WORD_W]),
          count: store_drain_data[2*WORD_W+:COUNT_W],
          area_len: store_drain_data[2*WORD_W+16+:AREA_LEN_W],
          epoch: store_drain_data[2*WORD_W+32]
      };

  // crossed pages return to the free list
  assign release_push = link_done;

  jfh_fifo #(
      .WIDTH(RELQ_W),
      .DEPTH(2)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_push),
      .in_ready(release_ready),
      .in_data({cursor_q.page, feed_q, !act_q.silent}),
      .out_valid(drain_release_valid),
      .out_ready(release_drain_ready),
      .out_data(release_out),
      .count(release_count)
  );

  assign drain_release_page = release_out[RELQ_W-1-:PAGE_W];
  assign drain_release_feed = release_out[1+:FEED_W];
  assign drain_release_counted = release_out[0];
  assign drain_rsv_release_valid = release_push && !act_q.silent;

  // segment tokens in output order
  always_comb begin
    token_in = '0;
    token_in.feed = feed_q;
    token_in.loss = act_q.loss;
    token_push = 1'b0;
    if (reader_q == R_ACT && !act_blocked) begin
      case (act_q.kind)
        ACT_FRAME: begin
          token_push = 1'b1;
          token_in.kind = SEG_FRAME;
          token_in.seq = list_q.cache.seq;
          token_in.count = list_q.cache.count;
          token_in.trim = act_q.trim;
          token_in.area_len = list_q.cache.area_len;
        end
        ACT_GAP: begin
          token_push = 1'b1;
          token_in.kind = SEG_GAP;
          token_in.seq = feed_drain_point[feed_q];
          token_in.value = WORD_W'(act_q.gap_count);
        end
        ACT_SES: begin
          token_push = 1'b1;
          token_in.kind = SEG_SES;
          token_in.value = WORD_W'(feed_drain_session[feed_q]);
        end
        default: ;
      endcase
    end
  end

  jfh_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(DR_TOKENS)
  ) u_token (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(token_push),
      .in_ready(token_ready),
      .in_data(token_in),
      .out_valid(token_valid),
      .out_ready(token_pop),
      .out_data(token_out),
      .count(token_count)
  );

  assign row_push = data_return;

  jfh_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(DR_PREFETCH_ROWS)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_push),
      .in_ready(row_ready),
      .in_data(store_drain_data),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data(row_out),
      .count(row_count)
  );

  // skipped frames are reported between handoffs
  assign skip_push = (reader_q == R_ACT) && !act_blocked && (act_q.kind == ACT_SKIP) &&
      !act_q.silent;

  jfh_fifo #(
      .WIDTH(FEED_W),
      .DEPTH(4)
  ) u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(skip_push),
      .in_ready(skip_ready),
      .in_data(feed_q),
      .out_valid(skip_valid),
      .out_ready(skip_pop),
      .out_data(skip_feed),
      .count(skip_count)
  );

  // emitter
  assign token_area_len = token_out.area_len;
  assign frame_words = area_words(token_area_len);

  always_comb begin
    gb_out_hdr_valid = 1'b0;
    gb_out_hdr = '0;
    gb_out_hdr.kind = token_out.kind;
    gb_out_hdr.feed = token_out.feed;
    gb_out_hdr.seq = token_out.seq;
    gb_out_hdr.value = token_out.value;
    gb_out_hdr.buffered = 1'b1;
    if (token_out.kind == SEG_FRAME) begin
      gb_out_hdr.count = token_out.count;
      gb_out_hdr.trim = token_out.trim;
      gb_out_hdr.area_len = token_out.area_len;
      gb_out_hdr.timestamp = row_out[WORD_W+:WORD_W];
    end
    if (emitter_q == E_HDR && token_valid) begin
      gb_out_hdr_valid = (token_out.kind != SEG_FRAME) || row_valid;
    end
  end

  assign hdr_take = gb_out_hdr_valid && out_gb_hdr_ready;

  always_comb begin
    gb_out_word_valid  = (emitter_q == E_WORDS) && row_valid;
    gb_out_word.data   = row_out[slot_q*WORD_W+:WORD_W];
    gb_out_word.last   = (word_index_q == frame_words - 1'b1);
    gb_out_word.status = '{fcs_error: 1'b0, framing_error: 1'b0, end_of_session: eos_q};
  end

  always_comb begin
    token_pop = 1'b0;
    row_pop   = 1'b0;
    if (emitter_q == E_HDR && hdr_take && token_out.kind != SEG_FRAME) begin
      token_pop = 1'b1;
    end
    if (gb_out_word_valid && out_gb_word_ready) begin
      row_pop   = (slot_q == 2'd3) || gb_out_word.last;
      token_pop = gb_out_word.last;
    end
  end

  assign drain_feed_loss_done = (emitter_q == E_HDR) && hdr_take &&
      (token_out.kind == SEG_GAP) && token_out.loss;
  assign drain_feed_loss_done_feed = token_out.feed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitter_q <= E_HDR;
      word_index_q <= '0;
      slot_q <= 2'd2;
    end else begin
      case (emitter_q)
        E_HDR: begin
          if (hdr_take && token_out.kind == SEG_FRAME) begin
            emitter_q <= E_WORDS;
            word_index_q <= '0;
            slot_q <= 2'd2;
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
    if (emitter_q == E_HDR && hdr_take && token_out.kind == SEG_FRAME) begin
      eos_q <= row_out[2*WORD_W+33];
    end
  end

  // drained reports
  assign emit_drained = (emitter_q == E_HDR) && hdr_take && (token_out.kind == SEG_FRAME);
  assign skip_pop = skip_valid && !emit_drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_valid_q <= 1'b0;
    end else begin
      drained_valid_q <= emit_drained || skip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_drained) begin
      drained_feed_q <= token_out.feed;
    end else if (skip_valid) begin
      drained_feed_q <= skip_feed;
    end
  end

  assign gb_arb_drained_valid = drained_valid_q;
  assign gb_arb_drained_feed  = drained_feed_q;

endmodule
