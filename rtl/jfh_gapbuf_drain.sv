module jfh_gapbuf_drain
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input act_t     [NFEEDS-1:0]      feed_drain_act,
    input list_t    [NFEEDS-1:0][1:0] list_drain_state,
    input seq_t     [NFEEDS-1:0]      feed_drain_point,
    input logic     [NFEEDS-1:0]      feed_drain_epoch,
    input logic     [NFEEDS-1:0]      feed_drain_reload,
    input session_t [NFEEDS-1:0]      feed_drain_session,
    input logic     [NFEEDS-1:0]      feed_drain_loss_stop,
    input seq_t     [NFEEDS-1:0]      feed_drain_loss_first,
    input seq_t     [NFEEDS-1:0]      feed_drain_loss_end,

    output logic      [NFEEDS-1:0] drain_feed_busy,
    output logic      [NFEEDS-1:0] drain_feed_output,
    output logic                   drain_feed_run_valid,
    output jfh_dset_t              drain_feed_run,
    output logic                   drain_feed_dset_valid,
    output jfh_dset_t              drain_feed_dset,
    output logic                   drain_feed_loss_issued,
    output feed_t                  drain_feed_loss_issued_feed,
    output logic                   drain_feed_loss_done,
    output feed_t                  drain_feed_loss_done_feed,
    output logic                   drain_feed_mode_done,
    output logic                   drain_feed_mode_ses,
    output feed_t                  drain_feed_mode_feed,
    output logic      [       1:0] drain_list_update_valid,
    output feed_t                  drain_list_update_feed,
    output pos_t      [       1:0] drain_list_update_pos,
    output logic      [       1:0] drain_list_update_known,
    output head_t     [       1:0] drain_list_update_cache,

    output logic [1:0]                 drain_store_read_valid,
    output logic [1:0][ROW_ADDR_W-1:0] drain_store_read_row,
    output logic [1:0][  DR_TAG_W-1:0] drain_store_read_tag,
    input  logic [1:0]                 store_drain_read_grant,
    input  logic [1:0]                 store_drain_data_valid,
    input  logic [1:0][  DR_TAG_W-1:0] store_drain_data_tag,
    input  logic [1:0][     ROW_W-1:0] store_drain_data,

    output logic [       1:0]             drain_link_valid,
    output logic [       1:0][PAGE_W-1:0] drain_link_page,
    input  logic [       1:0]             link_drain_grant,
    input  logic [       1:0]             link_drain_data_valid,
    input  logic [PAGE_W-1:0]             link_drain_next,

    output logic               drain_release_valid,
    output logic  [PAGE_W-1:0] drain_release_page,
    input  logic               release_drain_ready,
    output logic               drain_rsv_release_valid,
    output feed_t              drain_rsv_release_feed,

    output logic         gb_arb_drained_valid,
    output feed_t        gb_arb_drained_feed,
    output logic         gb_out_hdr_valid,
    output jfh_seg_hdr_t gb_out_hdr,
    input  logic         out_gb_hdr_ready,
    output logic         gb_out_word_valid,
    output jfh_word_t    gb_out_word,
    input  logic         out_gb_word_ready
);

  localparam int LISTQ_COUNT_W = $clog2(DR_LIST_ROWS + 1);
  localparam int LISTQ_PTR_W = $clog2(DR_LIST_ROWS);
  localparam int OUTQ_COUNT_W = $clog2(DR_OUT_ROWS + 1);
  localparam int TOKEN_PTR_W = $clog2(DR_TOKENS);
  localparam int RELQ_DEPTH = 4;
  localparam int RELQ_COUNT_W = $clog2(RELQ_DEPTH + 1);
  localparam int RELQ_W = PAGE_W + FEED_W + 1;
  localparam int SKIPQ_DEPTH = 4;
  localparam int SKIPQ_COUNT_W = $clog2(SKIPQ_DEPTH + 1);
  localparam int ENTRY_W = ROW_W + DR_TAG_W;

  typedef logic [STREAM_ROWS_W-1:0] rows_t;
  typedef logic [STREAM_ID_W-1:0] id_t;

  typedef enum logic [1:0] {
    I_IDLE,
    I_RUN,
    I_CLOSE
  } issuer_e;

  typedef enum logic {
    E_HDR,
    E_WORDS
  } emitter_e;

  // stream handed from the issuer to the merger
  typedef struct packed {
    feed_t feed;
    id_t   id;
    act_t  act;
  } stream_t;

  // issuer's last word on a stream that it has left
  typedef struct packed {
    rows_t [1:0] issued;
    pos_t [1:0]  cursor;
  } stream_end_t;

  // pick stage
  logic pick_valid_q;
  feed_t pick_feed_q;
  act_t pick_act_q;
  logic [FEED_W-1:0] rr_q;
  logic [NFEEDS-1:0] service;
  logic [NFEEDS-1:0] service_d1_q;
  logic [NFEEDS-1:0] service_d2_q;
  logic [NFEEDS-1:0] candidates;
  logic pick_found;
  feed_t pick_next;

  // issuer
  issuer_e issuer_q;
  feed_t issue_feed_q;
  id_t issue_id_q;
  logic [1:0] issue_active_q;
  pos_t [1:0] cursor_q;
  pos_t [1:0] tail_q;
  rows_t [1:0] issued_q;
  logic [1:0] link_have_q;
  logic [1:0][PAGE_W-1:0] link_page_q;
  logic [1:0][PAGE_W-1:0] link_next_q;
  logic [1:0] link_wait_q;
  logic [1:0][LISTQ_COUNT_W-1:0] credit_q;
  logic [2:0] open_streams_q;
  logic take;
  logic take_run;
  pos_t [1:0] view_cursor;
  logic [1:0] view_more;
  logic [1:0] can_issue;
  logic [1:0] row_grant;
  logic [1:0] at_page_end;
  logic [1:0] cross_now;
  logic [1:0] link_need;
  logic [1:0] more_to_issue;
  logic [1:0] owe_rows;
  rows_t [1:0] owe_diff;
  logic issue_open_q;
  logic share_used;
  logic want_close;
  logic close_done;
  logic issue_abandon;

  // stream handoff
  logic stream_push;
  stream_t stream_in;
  logic stream_ready;
  logic stream_valid;
  stream_t stream_out;
  logic stream_pop;
  logic [1:0] stream_count;
  stream_end_t [STREAMS-1:0] end_q;

  // per-list row queues
  logic [1:0] listq_push;
  logic [1:0] listq_ready;
  logic [1:0] listq_valid;
  logic [1:0][ENTRY_W-1:0] listq_out;
  logic [1:0] listq_pop;
  logic [1:0][LISTQ_COUNT_W-1:0] listq_count;
  logic [1:0][ROW_W-1:0] head_row;
  logic [1:0] head_id_is_cur;
  logic [1:0] head_id_dead;
  logic [1:0] peek_valid;
  logic [1:0] peek_tag_unused;
  seq_t [1:0] peek_seq;
  pos_t [1:0] head_pos;
  head_t [1:0] head_hdr;
  seq_t [1:0] head_end;

  // merger
  logic cur_valid_q;
  stream_t cur_q;
  logic cur_loaded_q;
  seq_t point_q;
  logic epoch_q;
  logic loss_stop_q;
  seq_t loss_first_q;
  seq_t loss_end_q;
  logic loss_sent_q;
  session_t session_q;
  rows_t [1:0] consumed_q;
  rows_t [1:0] accepted_q;
  logic progress_q;
  logic [1:0] touched_q;
  pos_t [1:0] next_pos_q;
  logic [1:0][PAGE_W-1:0] held_page_q;
  logic [1:0][FRAME_ROWS_W-1:0] rows_left_q;
  logic [1:0] emit_q;
  logic issuer_on_cur;
  logic issuer_free_issue;
  rows_t [1:0] cur_issued;
  pos_t [1:0] cur_cursor;
  list_t [1:0] cur_list;
  logic [1:0] rows_owed;
  logic [1:0] pending;
  logic [1:0] blocked;
  logic [1:0] avail;
  logic [1:0] covered;
  logic [1:0] ready;
  logic [1:0] complete;
  logic [1:0] acceptable;
  logic decide;
  logic do_loss;
  logic do_skip;
  logic do_emit;
  logic do_finish;
  logic do_record;
  logic sel;
  logic [FRAME_ROWS_W-1:0] sel_rows;
  logic [1:0] start_move;
  logic [1:0] want_move;
  logic [1:0] move_emit;
  logic [1:0] consume;
  logic [1:0] page_cross;
  logic [1:0] page_change;
  logic outq_list;
  logic release_list;
  logic [1:0] emit_busy;
  logic [1:0] drained_after;
  logic emit_first_q;
  logic emit_trimmed;
  logic walk_q;
  logic walk_list_q;
  logic [15:0] walk_pos_q;
  logic [COUNT_W-1:0] walk_left_q;
  logic [FRAME_ROWS_W-1:0] walk_row_q;
  logic [AREA_LEN_W-1:0] walk_area_q;
  logic [TOKEN_PTR_W-1:0] walk_token_q;
  logic [7:0] walk_prev_q;
  logic [10:0] walk_field_row;
  logic walk_ready;
  logic walk_over;
  logic walk_drop;
  logic walk_done;
  logic walk_read;
  logic [15:0] walk_len;
  logic [AREA_LEN_W:0] walk_start_word;
  logic ready_sel;
  logic [1:0] hint_lower;
  logic [1:0] hint_valid_q;
  seq_t [1:0] hint_seq_q;
  logic hold_release;
  logic [1:0] release_ok;
  logic loss_due;
  seq_t loss_target;

  // emitter side
  logic outq_push;
  logic outq_ready;
  logic outq_valid;
  logic [ROW_W-1:0] outq_out;
  logic outq_pop;
  logic [OUTQ_COUNT_W-1:0] outq_count;
  token_t [DR_TOKENS-1:0] token_entry_q;
  logic [DR_TOKENS-1:0] token_entry_valid_q;
  logic [TOKEN_PTR_W-1:0] token_head_q;
  logic [TOKEN_PTR_W-1:0] token_tail_q;
  logic token_push;
  token_t token_in;
  logic token_ready;
  logic token_valid;
  token_t token_out;
  logic token_pop;
  emitter_e emitter_q;
  logic [AREA_LEN_W:0] word_index_q;
  logic [1:0] slot_q;
  logic eos_q;
  logic hdr_take;
  logic [AREA_LEN_W:0] frame_words;
  logic release_push;
  logic release_ready;
  logic [RELQ_W-1:0] release_in;
  logic [RELQ_W-1:0] release_out;
  logic [RELQ_COUNT_W-1:0] release_count;
  logic skip_push;
  logic skip_ready;
  logic skip_valid;
  feed_t skip_feed;
  logic skip_pop;
  logic [SKIPQ_COUNT_W-1:0] skip_count;
  logic emit_drained;
  logic drained_valid_q;
  feed_t drained_feed_q;
  logic unused_counts;

  // queue levels are kept by the issuer's credit, and the release queue's feed and flag bits
  // were used at the push
  assign unused_counts = ^{release_count, skip_count, outq_count, stream_count, listq_ready,
      listq_count, release_out[FEED_W:0], peek_tag_unused};

  // feeds held by the issuer or the merger, and for two cycles after, so
  // their registered actions have caught up before they are picked again
  always_comb begin
    service = '0;
    if (issue_open_q) begin
      service[issue_feed_q] = 1'b1;
    end
    if (cur_valid_q) begin
      service[cur_q.feed] = 1'b1;
    end
    if (stream_valid) begin
      service[stream_out.feed] = 1'b1;
    end
    if (pick_valid_q) begin
      service[pick_feed_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_d1_q <= '0;
      service_d2_q <= '0;
    end else begin
      service_d1_q <= service;
      service_d2_q <= service_d1_q;
    end
  end

  assign drain_feed_busy = service | service_d1_q | service_d2_q;

  // pick stage, a registered round robin over the feeds of the pair
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      candidates[f] = (feed_drain_act[f].kind != ACT_NONE) && !service[f] && !service_d1_q[f] &&
          !service_d2_q[f];
    end
    pick_found = 1'b0;
    pick_next  = '0;
    for (int k = 0; k < NFEEDS; k++) begin
      logic [FEED_W-1:0] f;
      f = rr_q + FEED_W'(k);
      if (!pick_found && candidates[f]) begin
        pick_found = 1'b1;
        pick_next  = feed_t'(f);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      rr_q <= '0;
    end else begin
      if (take) begin
        pick_valid_q <= 1'b0;
        rr_q <= (32'(pick_feed_q) == NFEEDS - 1) ? '0 : FEED_W'(pick_feed_q + 1'b1);
      end else if (!pick_valid_q) begin
        pick_valid_q <= pick_found;
      end else begin
        pick_valid_q <= (feed_drain_act[pick_feed_q].kind != ACT_NONE);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!pick_valid_q) begin
      pick_feed_q <= pick_next;
      pick_act_q  <= feed_drain_act[pick_next];
    end else begin
      pick_act_q <= feed_drain_act[pick_feed_q];
    end
  end

  // issuer
  assign take = pick_valid_q && (issuer_q == I_IDLE) && stream_ready && (open_streams_q < 3'd2);
  assign take_run = take && (pick_act_q.kind == ACT_RUN);

  assign stream_push = take;
  assign stream_in = '{feed: pick_feed_q, id: issue_id_q + 1'b1, act: pick_act_q};

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      at_page_end[l] = (cursor_q[l].row == POS_ROW_W'(PAGE_ROWS));
      more_to_issue[l] = issue_active_q[l] && (cursor_q[l] != tail_q[l]);
      // a stream's first rows are requested in the cycle it is taken
      view_cursor[l] = take_run ? list_drain_state[pick_feed_q][l].head : cursor_q[l];
      view_more[l] = take_run ? (list_drain_state[pick_feed_q][l].has_page &&
          (view_cursor[l] != list_drain_state[pick_feed_q][l].tail)) : more_to_issue[l];
      owe_diff[l] = accepted_q[l] - issued_q[l];
      owe_rows[l] = cur_valid_q && (cur_q.id == issue_id_q) && (owe_diff[l] != '0) &&
          !owe_diff[l][STREAM_ROWS_W-1];
      can_issue[l] = view_more[l] && (view_cursor[l].row != POS_ROW_W'(PAGE_ROWS)) &&
          (32'(credit_q[l]) < DR_LIST_ROWS) &&
          (take_run || (issuer_q == I_RUN) || ((issuer_q == I_CLOSE) && owe_rows[l]));
      link_need[l] = issue_active_q[l] && (cursor_q[l].page != tail_q[l].page) &&
          !(link_have_q[l] && (link_page_q[l] == cursor_q[l].page));
      cross_now[l] = issue_active_q[l] && at_page_end[l] && link_have_q[l] &&
          (link_page_q[l] == cursor_q[l].page) && (cursor_q[l] != tail_q[l]);
    end
  end

  // each list has its own read and link port
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      drain_store_read_valid[l] = ((issuer_q != I_IDLE) || take_run) && can_issue[l];
      drain_store_read_row[l] = row_addr(view_cursor[l]);
      drain_store_read_tag[l] = {
        take_run ? issue_id_q + 1'b1 : issue_id_q,
        l[0],
        view_cursor[l].page,
        view_cursor[l].row[ROW_IDX_W-1:0]
      };
      row_grant[l] = drain_store_read_valid[l] && store_drain_read_grant[l];
      drain_link_valid[l] = (issuer_q != I_IDLE) && !link_wait_q[l] && link_need[l];
      drain_link_page[l] = cursor_q[l].page;
    end
  end

  // a ready feed keeps the pair for a share of rows once it has made progress
  assign share_used = (32'(issued_q[0]) + 32'(issued_q[1]) >= DR_SHARE_ROWS) && progress_q &&
      cur_valid_q && (cur_q.id == issue_id_q);
  assign want_close = (issuer_q == I_RUN) && pick_valid_q && (share_used || (more_to_issue == '0));
  assign close_done = (issuer_q == I_CLOSE) && (owe_rows == '0);
  assign issue_abandon = do_finish && (cur_q.id == issue_id_q) && (issuer_q != I_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuer_q <= I_IDLE;
      issue_id_q <= '0;
      issue_active_q <= '0;
      issued_q <= '0;
      link_have_q <= '0;
      link_wait_q <= '0;
      credit_q <= '0;
      open_streams_q <= '0;
      issue_open_q <= 1'b0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (row_grant[l] != listq_pop[l]) begin
          credit_q[l] <= row_grant[l] ? credit_q[l] + 1'b1 : credit_q[l] - 1'b1;
        end
        if (row_grant[l]) begin
          issued_q[l] <= issued_q[l] + 1'b1;
        end
        if (cross_now[l]) begin
          link_have_q[l] <= 1'b0;
        end
        if (drain_link_valid[l] && link_drain_grant[l]) begin
          link_wait_q[l] <= 1'b1;
          link_have_q[l] <= 1'b0;
        end
        if (link_wait_q[l] && link_drain_data_valid[l]) begin
          link_wait_q[l] <= 1'b0;
          link_have_q[l] <= 1'b1;
        end
      end
      if (take != do_finish) begin
        open_streams_q <= take ? open_streams_q + 1'b1 : open_streams_q - 1'b1;
      end

      case (issuer_q)
        I_IDLE: begin
          if (take) begin
            issue_id_q <= issue_id_q + 1'b1;
            for (int l = 0; l < 2; l++) begin
              issued_q[l] <= rows_t'(row_grant[l]);
            end
            link_have_q <= '0;
            if (pick_act_q.kind == ACT_RUN) begin
              issuer_q <= I_RUN;
              for (int l = 0; l < 2; l++) begin
                issue_active_q[l] <= list_drain_state[pick_feed_q][l].has_page;
              end
            end else begin
              issue_active_q <= '0;
            end
          end
        end
        I_RUN: begin
          if (issue_abandon) begin
            issuer_q <= I_IDLE;
          end else if (want_close) begin
            issuer_q <= I_CLOSE;
          end
        end
        I_CLOSE: begin
          if (issue_abandon) begin
            issuer_q <= I_IDLE;
          end else if (close_done) begin
            issuer_q <= I_IDLE;
          end
        end
        default: issuer_q <= I_IDLE;
      endcase

      if (take) begin
        issue_open_q <= 1'b1;
      end else if (do_finish && (cur_q.id == issue_id_q)) begin
        issue_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      issue_feed_q <= pick_feed_q;
      for (int l = 0; l < 2; l++) begin
        cursor_q[l] <= view_cursor[l];
        if (row_grant[l]) begin
          cursor_q[l].row <= view_cursor[l].row + 1'b1;
        end
      end
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (row_grant[l]) begin
          cursor_q[l].row <= cursor_q[l].row + 1'b1;
        end
        if (cross_now[l]) begin
          cursor_q[l] <= '{page: link_next_q[l], row: '0};
        end
      end
    end
    for (int l = 0; l < 2; l++) begin
      tail_q[l] <= take ? list_drain_state[pick_feed_q][l].tail :
          list_drain_state[issue_feed_q][l].tail;
    end
    for (int l = 0; l < 2; l++) begin
      if (drain_link_valid[l] && link_drain_grant[l]) begin
        link_page_q[l] <= cursor_q[l].page;
      end
      if (link_wait_q[l] && link_drain_data_valid[l]) begin
        link_next_q[l] <= link_drain_next;
      end
    end
    if (take && (pick_act_q.kind != ACT_RUN)) begin
      end_q[issue_id_q+1'b1].issued <= '0;
      end_q[issue_id_q+1'b1].cursor <= '0;
    end
    if (close_done) begin
      end_q[issue_id_q].issued <= issued_q;
      end_q[issue_id_q].cursor <= cursor_q;
    end
  end

  jfh_fifo #(
      .WIDTH($bits(stream_t)),
      .DEPTH(2)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stream_push),
      .in_ready(stream_ready),
      .in_data(stream_in),
      .out_valid(stream_valid),
      .out_ready(stream_pop),
      .out_data(stream_out),
      .count(stream_count)
  );

  // returned rows, one queue per list, passed straight to the merger when the queue is empty
  for (genvar l = 0; l < 2; l++) begin : g_listq
    logic [ENTRY_W-1:0] fifo_out;
    logic fifo_valid;
    logic bypass;

    assign bypass = !fifo_valid && store_drain_data_valid[l];
    assign listq_push[l] = store_drain_data_valid[l] && !(bypass && listq_pop[l]);
    assign listq_valid[l] = fifo_valid || store_drain_data_valid[l];
    assign listq_out[l] = fifo_valid ? fifo_out : {store_drain_data_tag[l], store_drain_data[l]};

    // queue storage, read at its head and at the next header behind a moving frame
    logic [DR_LIST_ROWS-1:0][ENTRY_W-1:0] entry_q;
    logic [LISTQ_PTR_W-1:0] read_ptr_q;
    logic [LISTQ_COUNT_W-1:0] count_q;
    logic [ENTRY_W-1:0] peek_entry;

    assign fifo_valid = (count_q != '0);
    assign fifo_out = entry_q[read_ptr_q];
    assign listq_count[l] = count_q;
    assign listq_ready[l] = (count_q != LISTQ_COUNT_W'(DR_LIST_ROWS));
    assign peek_entry = entry_q[read_ptr_q+LISTQ_PTR_W'(rows_left_q[l])];
    assign peek_valid[l] = (32'(rows_left_q[l]) < 32'(count_q)) && cur_valid_q &&
        (peek_entry[ENTRY_W-1-:STREAM_ID_W] == cur_q.id);
    assign peek_seq[l] = row_head(peek_entry[ROW_W-1:0]).seq;
    assign peek_tag_unused[l] = ^peek_entry[ENTRY_W-STREAM_ID_W-1:ROW_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q <= '0;
        count_q <= '0;
      end else begin
        if (listq_pop[l] && fifo_valid) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
        if (listq_push[l] != (listq_pop[l] && fifo_valid)) begin
          count_q <= listq_push[l] ? count_q + 1'b1 : count_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (listq_push[l]) begin
        entry_q[read_ptr_q+LISTQ_PTR_W'(count_q)] <= {store_drain_data_tag[l], store_drain_data[l]};
      end
    end

    always_comb begin
      id_t tag_id;
      tag_id = listq_out[l][ENTRY_W-1-:STREAM_ID_W];
      head_row[l] = listq_out[l][ROW_W-1:0];
      head_pos[l] = '{
          page: listq_out[l][ROW_W+ROW_IDX_W+:PAGE_W],
          row: POS_ROW_W'(listq_out[l][ROW_W+:ROW_IDX_W])
      };
      head_id_is_cur[l] = listq_valid[l] && cur_valid_q && (tag_id == cur_q.id);
      head_id_dead[l] = listq_valid[l] && !(cur_valid_q && (tag_id == cur_q.id)) &&
          !(tag_id == (cur_valid_q ? cur_q.id + 1'b1 : issue_id_q)) &&
          !(!cur_valid_q && (tag_id == issue_id_q + 1'b1));
      head_hdr[l] = row_head(head_row[l]);
      head_end[l] = head_hdr[l].seq + seq_t'(head_hdr[l].count);
    end
  end

  // merger: stream state seen from the issuer
  always_comb begin
    issuer_on_cur = cur_valid_q && (issuer_q != I_IDLE) && (issue_id_q == cur_q.id);
    issuer_free_issue = issuer_on_cur && (issuer_q == I_RUN);
    for (int l = 0; l < 2; l++) begin
      cur_issued[l] = issuer_on_cur ? issued_q[l] : end_q[cur_q.id].issued[l];
      cur_cursor[l] = issuer_on_cur ? cursor_q[l] : end_q[cur_q.id].cursor[l];
      cur_list[l] = list_drain_state[cur_q.feed][l];
      rows_owed[l] = (cur_issued[l] != consumed_q[l]);
      avail[l] = cur_loaded_q && head_id_is_cur[l] && (rows_left_q[l] == '0);
      // nothing of this list in hand yet, but the issuer will fetch more
      pending[l] = !avail[l] && ((rows_left_q[l] != '0) || rows_owed[l] ||
          (issuer_free_issue && issue_active_q[l] && (cursor_q[l] != tail_q[l])));
      // the list holds frames this stream has not fetched
      blocked[l] = !avail[l] && !pending[l] && touched_q[l] && cur_list[l].has_page &&
          (cur_cursor[l] != cur_list[l].tail);
      if (!touched_q[l] && !avail[l] && !pending[l] && cur_list[l].has_page &&
          (cur_list[l].head != cur_list[l].tail)) begin
        blocked[l] = 1'b1;
      end
    end
  end

  // merger: header decisions
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic epoch_ok;
      logic marker;
      epoch_ok = (head_hdr[l].epoch == epoch_q);
      marker = (head_hdr[l].count == '0);
      covered[l] = avail[l] &&
          (cur_q.act.silent || (epoch_ok && (marker ? seq_at_or_before(head_hdr[l].seq, point_q) :
                                             seq_at_or_before(head_end[l], point_q))));
      ready[l] = avail[l] && !cur_q.act.silent && epoch_ok && !marker &&
          seq_at_or_before(head_hdr[l].seq, point_q);
      complete[l] = rows_t'(cur_issued[l] - consumed_q[l]) >=
          rows_t'(frame_rows(head_hdr[l].count, head_hdr[l].area_len));
      acceptable[l] = complete[l] || issuer_free_issue;
      page_cross[l] = head_pos[l].page != held_page_q[l];
    end
  end

  // a decision on list 1 must not meet a page release of list 0's moving frame
  assign hold_release = cur_valid_q && (rows_left_q[0] != '0) && head_id_is_cur[0] &&
      (!emit_q[0] || outq_ready) && page_cross[0];
  assign release_ok[0] = !page_cross[0] || release_ready;
  assign release_ok[1] = !page_cross[1] || (release_ready && !hold_release);

  assign ready_sel = ready[1] && !(ready[0] && seq_at_or_before(head_hdr[0].seq, head_hdr[1].seq));

  // The other list need not be waited for when its head header, held since the stream began or
  // read from the queue behind a moving frame, is higher, or when it holds nothing more.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      hint_lower[l] = (ready_sel != l[0]) &&
          ((hint_valid_q[l] && !touched_q[l] &&
            seq_at_or_before(head_hdr[ready_sel].seq, hint_seq_q[l])) ||
           (emit_busy[l] && peek_valid[l] &&
            seq_at_or_before(head_hdr[ready_sel].seq, peek_seq[l])) || drained_after[l]);
    end
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      emit_busy[l] = (rows_left_q[l] != '0) && emit_q[l];
      // the moving frame is the last one the list holds
      drained_after[l] = emit_busy[l] &&
          (rows_t'(cur_issued[l] - consumed_q[l]) == rows_t'(rows_left_q[l])) &&
          !(issuer_free_issue && issue_active_q[l] && (cursor_q[l] != tail_q[l])) &&
          (cur_cursor[l] == cur_list[l].tail);
    end
  end

  assign loss_target = seq_before(point_q, loss_end_q) ? loss_end_q : point_q;
  assign loss_due = cur_loaded_q && !cur_q.act.silent && loss_stop_q && !loss_sent_q &&
      seq_at_or_before(
      loss_first_q, point_q
  );
  assign decide = cur_valid_q && cur_loaded_q && (cur_q.act.kind == ACT_RUN) &&
      !feed_drain_reload[cur_q.feed];

  // A covered frame is skipped on either list while the other list's frame
  // is still moving, so a long fill does not hold back the frames it covers.
  always_comb begin
    do_record = 1'b0;
    do_loss = 1'b0;
    do_skip = 1'b0;
    do_emit = 1'b0;
    do_finish = 1'b0;
    sel = 1'b0;
    if (cur_valid_q && cur_loaded_q && (cur_q.act.kind != ACT_RUN)) begin
      do_record = token_ready || (cur_q.act.kind == ACT_DONE);
      do_finish = do_record;
    end else if (decide) begin
      if (loss_due) begin
        do_loss = token_ready;
      end else if (covered != '0) begin
        sel = !covered[0];
        do_skip = acceptable[sel] && (cur_q.act.silent || skip_ready) && release_ok[sel];
        do_finish = !acceptable[sel] && (rows_left_q == '0);
      end else if ((emit_busy == 2'b11) || walk_q) begin
        do_finish = 1'b0;
      end else if ((ready != '0) && ((pending & ~hint_lower) == '0) &&
                   ((blocked & ~hint_lower) == '0)) begin
        sel = ready_sel;
        if (!acceptable[sel]) begin
          do_finish = (rows_left_q == '0);
        end else begin
          do_emit = token_ready && (emit_trimmed || emit_busy[!sel] ||
              (outq_ready && release_ok[sel]));
        end
      end else if ((ready != '0) && ((blocked & ~hint_lower) != '0)) begin
        do_finish = (rows_left_q == '0);
      end else if (pending == '0) begin
        do_finish = 1'b1;
      end
    end
  end

  assign sel_rows = frame_rows(head_hdr[sel].count, head_hdr[sel].area_len);

  // rows move one a cycle per list, the header row in the cycle of its
  // decision, and list 0 releases first when both lists leave a page
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      logic walking;
      walking = walk_q && (walk_list_q == l[0]);
      start_move[l] = (do_skip || (do_emit && !emit_trimmed && !emit_busy[!sel])) && (sel == l[0]);
      move_emit[l] = start_move[l] ? do_emit : (emit_q[l] && !walking);
      want_move[l] = start_move[l] || (cur_valid_q && (rows_left_q[l] != '0) &&
          head_id_is_cur[l] && (walking ? walk_drop : (!emit_q[l] || (outq_ready &&
          !(emit_busy[!l[0]] && (emit_first_q != l[0]))))));
    end
    consume[0] = want_move[0] && (!page_cross[0] || release_ready);
    consume[1] = want_move[1] && (!page_cross[1] || (release_ready &&
        !(consume[0] && page_cross[0])));
    for (int l = 0; l < 2; l++) begin
      page_change[l] = consume[l] && page_cross[l];
      listq_pop[l]   = consume[l] || head_id_dead[l];
    end
  end

  assign outq_push = (consume[0] && move_emit[0]) || (consume[1] && move_emit[1]);
  assign outq_list = consume[1] && move_emit[1];
  assign release_list = !page_change[0];

  // Messages that D trims from a frame are passed over here, one length field
  // or one row a cycle, while earlier records are still being handed over.
  // Rows before the first kept length are dropped, and the header tells
  // jfh_out the area word and byte at which that length starts.
  assign emit_trimmed = seq_before(head_hdr[sel].seq, point_q);

  always_comb begin
    logic [ROW_W-1:0] row;
    logic [15:0] field_byte;
    logic [4:0] at;
    row = head_row[walk_list_q];
    field_byte = 16'(AREA_ROW_OFFSET) + walk_pos_q;
    walk_field_row = field_byte[15:5];
    at = field_byte[4:0];
    walk_ready = walk_q && head_id_is_cur[walk_list_q];
    walk_over = (walk_pos_q >= 16'(walk_area_q));
    walk_drop = 1'b0;
    walk_done = 1'b0;
    walk_read = 1'b0;
    walk_len = '0;
    if (walk_ready) begin
      if (!walk_over && (walk_field_row > 11'(walk_row_q))) begin
        walk_drop = 1'b1;
      end else if ((walk_left_q == '0) || walk_over) begin
        walk_done = 1'b1;
      end else if ((walk_field_row == 11'(walk_row_q)) && (at == 5'd31)) begin
        walk_drop = 1'b1;
      end else begin
        walk_read = 1'b1;
        if (walk_field_row != 11'(walk_row_q)) begin
          walk_len = {walk_prev_q, row[7:0]};
        end else begin
          walk_len = {row[8*at+:8], row[8*(at+5'd1)+:8]};
        end
      end
    end
  end

  assign walk_start_word = (AREA_LEN_W + 1)'((walk_pos_q + 16'd6) >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
    end else begin
      if (do_emit && emit_trimmed) begin
        walk_q <= 1'b1;
      end else if (walk_done || do_finish) begin
        walk_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_emit && emit_trimmed) begin
      walk_list_q  <= sel;
      walk_pos_q   <= '0;
      walk_left_q  <= COUNT_W'(point_q - head_hdr[sel].seq);
      walk_row_q   <= '0;
      walk_area_q  <= head_hdr[sel].area_len;
      walk_token_q <= token_tail_q;
    end
    if (walk_drop && consume[walk_list_q]) begin
      walk_row_q  <= walk_row_q + 1'b1;
      walk_prev_q <= head_row[walk_list_q][ROW_W-1-:8];
    end
    if (walk_read) begin
      walk_pos_q  <= walk_pos_q + 16'd2 + walk_len;
      walk_left_q <= walk_left_q - 1'b1;
    end
  end

  // merger state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_loaded_q <= 1'b0;
      rows_left_q <= '0;
      emit_q <= '0;
      emit_first_q <= 1'b0;
      consumed_q <= '0;
      accepted_q <= '0;
      progress_q <= 1'b0;
      touched_q <= '0;
      loss_sent_q <= 1'b0;
    end else begin
      if (!cur_valid_q || do_finish) begin
        cur_valid_q <= stream_valid && !do_finish;
        cur_loaded_q <= 1'b0;
        rows_left_q <= '0;
        consumed_q <= '0;
        accepted_q <= '0;
        progress_q <= 1'b0;
        touched_q <= '0;
        loss_sent_q <= 1'b0;
      end else begin
        if (!cur_loaded_q || feed_drain_reload[cur_q.feed]) begin
          cur_loaded_q <= !feed_drain_reload[cur_q.feed];
        end
        if (!loss_stop_q) begin
          loss_sent_q <= 1'b0;
        end
        if (do_loss) begin
          loss_sent_q <= 1'b1;
          progress_q  <= 1'b1;
        end
        if (do_skip || do_emit) begin
          accepted_q[sel] <= consumed_q[sel] + rows_t'(sel_rows);
          progress_q <= 1'b1;
        end
        // the list whose frame entered the output queue first keeps it
        if (emit_busy == 2'b01) begin
          emit_first_q <= 1'b0;
        end else if (emit_busy == 2'b10) begin
          emit_first_q <= 1'b1;
        end else if (emit_busy == 2'b00) begin
          emit_first_q <= sel;
        end
        for (int l = 0; l < 2; l++) begin
          if (start_move[l]) begin
            rows_left_q[l] <= sel_rows - 1'b1;
            emit_q[l] <= do_emit;
          end else if (do_emit && (emit_trimmed || emit_busy[!sel]) && (sel == l[0])) begin
            rows_left_q[l] <= sel_rows;
            emit_q[l] <= 1'b1;
          end else if (consume[l]) begin
            rows_left_q[l] <= rows_left_q[l] - 1'b1;
          end
          if (consume[l]) begin
            consumed_q[l] <= consumed_q[l] + 1'b1;
            touched_q[l]  <= 1'b1;
          end
        end
      end
    end
  end

  assign stream_pop = stream_valid && (!cur_valid_q || do_finish) && !do_finish;

  // running drain point of the stream, loaded from the feed and kept here
  always_ff @(posedge clk) begin
    if (!cur_valid_q) begin
      cur_q <= stream_out;
    end
    if (cur_valid_q && (!cur_loaded_q || feed_drain_reload[cur_q.feed])) begin
      point_q   <= feed_drain_point[cur_q.feed];
      epoch_q   <= feed_drain_epoch[cur_q.feed];
      session_q <= feed_drain_session[cur_q.feed];
      for (int l = 0; l < 2; l++) begin
        next_pos_q[l] <= cur_list[l].head;
        held_page_q[l] <= cur_list[l].head.page;
        hint_valid_q[l] <= cur_list[l].has_page && (cur_list[l].head != cur_list[l].tail) &&
            cur_list[l].known;
        hint_seq_q[l] <= cur_list[l].cache.seq;
      end
    end
    if (cur_valid_q) begin
      loss_stop_q  <= feed_drain_loss_stop[cur_q.feed];
      loss_first_q <= feed_drain_loss_first[cur_q.feed];
      loss_end_q   <= feed_drain_loss_end[cur_q.feed];
    end
    if (do_loss) begin
      point_q <= loss_target;
    end
    if (do_emit && seq_before(point_q, head_end[sel])) begin
      point_q <= head_end[sel];
    end
    for (int l = 0; l < 2; l++) begin
      if (consume[l]) begin
        next_pos_q[l]  <= '{page: head_pos[l].page, row: head_pos[l].row + 1'b1};
        held_page_q[l] <= head_pos[l].page;
      end
    end
  end

  // the running point goes back to the feed as each record is decided
  always_comb begin
    drain_feed_run_valid = 1'b0;
    drain_feed_run = '{feed: cur_q.feed, epoch: epoch_q, seq: point_q};
    if (do_loss) begin
      drain_feed_run_valid = 1'b1;
      drain_feed_run.seq   = loss_target;
    end else if (do_emit && seq_before(point_q, head_end[sel])) begin
      drain_feed_run_valid = 1'b1;
      drain_feed_run.seq   = head_end[sel];
    end else if (do_record && (cur_q.act.kind == ACT_GAP)) begin
      drain_feed_run_valid = 1'b1;
      drain_feed_run.seq   = cur_q.act.target;
    end else if (do_record && (cur_q.act.kind == ACT_SES)) begin
      drain_feed_run_valid = 1'b1;
      drain_feed_run.epoch = !epoch_q;
      drain_feed_run.seq   = seq_t'(1);
    end
  end

  // list heads follow the stream into each new page, and settle when it ends
  always_comb begin
    drain_list_update_valid = '0;
    drain_list_update_feed  = cur_q.feed;
    drain_list_update_pos   = next_pos_q;
    drain_list_update_known = '0;
    drain_list_update_cache = head_hdr;
    for (int l = 0; l < 2; l++) begin
      if (page_change[l]) begin
        drain_list_update_valid[l] = 1'b1;
        drain_list_update_pos[l]   = head_pos[l];
      end
    end
    if (do_finish && (cur_q.act.kind == ACT_RUN)) begin
      for (int l = 0; l < 2; l++) begin
        drain_list_update_valid[l] = touched_q[l] || avail[l];
        drain_list_update_known[l] = avail[l];
      end
    end
  end

  // pages the merger has passed go back
  assign release_push = (page_change != '0);
  assign release_in   = {held_page_q[release_list], cur_q.feed, !cur_q.act.silent};

  jfh_fifo #(
      .WIDTH(RELQ_W),
      .DEPTH(RELQ_DEPTH)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_push),
      .in_ready(release_ready),
      .in_data(release_in),
      .out_valid(drain_release_valid),
      .out_ready(release_drain_ready),
      .out_data(release_out),
      .count(release_count)
  );

  assign drain_release_page = release_out[RELQ_W-1-:PAGE_W];
  assign drain_rsv_release_valid = release_push && release_in[0];
  assign drain_rsv_release_feed = release_in[1+:FEED_W];

  // feed events
  always_comb begin
    drain_feed_loss_issued = do_loss || (do_record && (cur_q.act.kind == ACT_GAP) &&
        cur_q.act.loss);
    drain_feed_loss_issued_feed = cur_q.feed;
    drain_feed_mode_done = do_record &&
        ((cur_q.act.kind == ACT_SES) || (cur_q.act.kind == ACT_DONE));
    drain_feed_mode_ses = (cur_q.act.kind == ACT_SES);
    drain_feed_mode_feed = cur_q.feed;
  end

  // segment tokens in output order
  always_comb begin
    token_in = '0;
    token_in.feed = cur_q.feed;
    token_push = 1'b0;
    if (do_emit) begin
      token_push = 1'b1;
      token_in.kind = SEG_FRAME;
      token_in.seq = head_hdr[sel].seq;
      token_in.count = head_hdr[sel].count;
      token_in.trim = seq_before(head_hdr[sel].seq, point_q) ?
          COUNT_W'(point_q - head_hdr[sel].seq) : '0;
      token_in.area_len = head_hdr[sel].area_len;
      token_in.set_point = seq_before(point_q, head_end[sel]);
      token_in.point_epoch = epoch_q;
      token_in.point = head_end[sel];
      token_in.timestamp = head_row[sel][WORD_W+:WORD_W];
      token_in.end_of_session = head_row[sel][2*WORD_W+33];
      token_in.walked = !emit_trimmed;
      token_in.start_word = '0;
      token_in.start_byte = 3'd6;
    end else if (do_loss) begin
      token_push = 1'b1;
      token_in.kind = SEG_GAP;
      token_in.loss = 1'b1;
      token_in.seq = point_q;
      token_in.value = WORD_W'(loss_target - point_q);
      token_in.set_point = 1'b1;
      token_in.point_epoch = epoch_q;
      token_in.point = loss_target;
    end else if (do_record && (cur_q.act.kind == ACT_GAP)) begin
      token_push = 1'b1;
      token_in.kind = SEG_GAP;
      token_in.loss = cur_q.act.loss;
      token_in.seq = cur_q.act.first;
      token_in.value = WORD_W'(cur_q.act.target - cur_q.act.first);
      token_in.set_point = 1'b1;
      token_in.point_epoch = epoch_q;
      token_in.point = cur_q.act.target;
    end else if (do_record && (cur_q.act.kind == ACT_SES)) begin
      token_push = 1'b1;
      token_in.kind = SEG_SES;
      token_in.value = WORD_W'(session_q);
      token_in.set_point = 1'b1;
      token_in.point_epoch = !epoch_q;
      token_in.point = seq_t'(1);
    end
  end

  assign token_ready = !token_entry_valid_q[token_tail_q];
  assign token_valid = token_entry_valid_q[token_head_q];
  assign token_out   = token_entry_q[token_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_entry_valid_q <= '0;
      token_head_q <= '0;
      token_tail_q <= '0;
    end else begin
      if (token_push) begin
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
    if (token_push) begin
      token_entry_q[token_tail_q] <= token_in;
    end
    if (walk_done) begin
      token_entry_q[walk_token_q].walked <= 1'b1;
      token_entry_q[walk_token_q].start_word <= walk_start_word;
      token_entry_q[walk_token_q].start_byte <= 3'(walk_pos_q + 16'd6);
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
      .in_valid(outq_push),
      .in_ready(outq_ready),
      .in_data(head_row[outq_list]),
      .out_valid(outq_valid),
      .out_ready(outq_pop),
      .out_data(outq_out),
      .count(outq_count)
  );

  // the drain point moves as each record is handed over
  assign drain_feed_dset_valid = hdr_take && token_out.set_point;
  assign drain_feed_dset = '{
          feed: token_out.feed,
          epoch: token_out.point_epoch,
          seq: token_out.point
      };

  // skipped frames are reported between handovers
  assign skip_push = do_skip && !cur_q.act.silent;

  jfh_fifo #(
      .WIDTH(FEED_W),
      .DEPTH(SKIPQ_DEPTH)
  ) u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(skip_push),
      .in_ready(skip_ready),
      .in_data(cur_q.feed),
      .out_valid(skip_valid),
      .out_ready(skip_pop),
      .out_data(skip_feed),
      .count(skip_count)
  );

  // emitter
  assign frame_words = area_words(token_out.area_len);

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
      gb_out_hdr.timestamp = token_out.timestamp;
      gb_out_hdr.value = '0;
      gb_out_hdr.value[0+:AREA_LEN_W+1] = token_out.start_word;
      gb_out_hdr.value[START_BYTE_LSB+:3] = token_out.start_byte;
    end
    if (emitter_q == E_HDR && token_valid) begin
      gb_out_hdr_valid = (token_out.kind != SEG_FRAME) || (outq_valid && token_out.walked);
    end
  end

  assign hdr_take = gb_out_hdr_valid && out_gb_hdr_ready;

  always_comb begin
    gb_out_word_valid  = (emitter_q == E_WORDS) && outq_valid;
    gb_out_word.data   = outq_out[slot_q*WORD_W+:WORD_W];
    gb_out_word.last   = (word_index_q == frame_words - 1'b1);
    gb_out_word.status = '{fcs_error: 1'b0, framing_error: 1'b0, end_of_session: eos_q};
  end

  always_comb begin
    token_pop = 1'b0;
    outq_pop  = 1'b0;
    if (emitter_q == E_HDR && hdr_take && token_out.kind != SEG_FRAME) begin
      token_pop = 1'b1;
    end
    if (gb_out_word_valid && out_gb_word_ready) begin
      outq_pop  = (slot_q == 2'd3) || gb_out_word.last;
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
            word_index_q <= token_out.start_word;
            slot_q <= 2'(token_out.start_word + 2'd2);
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
      eos_q <= token_out.end_of_session;
    end
  end

  // drained reports, one a cycle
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
