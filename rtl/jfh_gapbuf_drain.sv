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
    output logic                   drain_feed_pass_valid,
    output jfh_pass_t              drain_feed_pass,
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
  localparam int RELQ_DEPTH = 4;
  localparam int RELQ_COUNT_W = $clog2(RELQ_DEPTH + 1);
  localparam int RELQ_W = PAGE_W + FEED_W + 1;

  // a returned row with the header fields the merger compares
  typedef struct packed {
    logic [DR_TAG_W-1:0] tag;
    seq_t end_seq;
    logic [FRAME_ROWS_W-1:0] rows;
    logic marker;
    logic [ROW_W-1:0] row;
  } entry_t;

  // issuer
  logic stream_valid;
  dr_stream_t stream_out;
  logic stream_pop;
  logic [STREAMS-1:0] issue_open;
  logic [1:0] issue_more;

  // per-list row queues
  logic [1:0] listq_pop;
  logic [1:0] listq_head_valid;
  logic [1:0][LISTQ_COUNT_W-1:0] listq_count;
  logic [1:0][ROW_W-1:0] head_row;
  dr_id_t [1:0] head_id;
  logic [1:0] head_id_is_cur;
  logic [1:0] head_id_dead;
  logic [1:0] peek_valid;
  seq_t [1:0] peek_seq;
  pos_t [1:0] head_pos;
  head_t [1:0] head_hdr;
  seq_t [1:0] head_end;
  logic [1:0][FRAME_ROWS_W-1:0] head_rows;
  logic [1:0] head_marker;
  logic [1:0] head_trimmed;
  logic [1:0] head_extends;
  logic [1:0][COUNT_W-1:0] head_trim;
  dr_rows_t [1:0] head_accepted;

  // merger
  logic cur_valid_q;
  dr_stream_t cur_q;
  logic cur_loaded_q;
  seq_t point_q;
  logic epoch_q;
  logic loss_stop_q;
  seq_t loss_first_q;
  seq_t loss_end_q;
  logic loss_sent_q;
  session_t session_q;
  dr_rows_t [1:0] consumed_q;
  dr_rows_t [1:0] accepted_q;
  logic progress_q;
  logic [1:0] touched_q;
  pos_t [1:0] next_pos_q;
  logic [1:0][PAGE_W-1:0] held_page_q;
  logic [1:0][FRAME_ROWS_W-1:0] rows_left_q;
  logic [1:0] emit_q;
  logic issuer_free_issue;
  dr_rows_t [1:0] cur_issued;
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
  logic [1:0] update_valid;
  pos_t [1:0] update_pos;
  logic [1:0] update_known;
  logic [1:0] update_valid_q;
  feed_t update_feed_q;
  pos_t [1:0] update_pos_q;
  logic [1:0] update_known_q;
  head_t [1:0] update_cache_q;
  logic emit_first_q;
  logic emit_trimmed;
  logic walk_q;
  logic walk_list_q;
  logic [15:0] walk_pos_q;
  logic [COUNT_W-1:0] walk_left_q;
  logic [FRAME_ROWS_W-1:0] walk_row_q;
  logic [AREA_LEN_W-1:0] walk_area_q;
  logic [DR_TOKEN_PTR_W-1:0] walk_token_q;
  logic [7:0] walk_prev_q;
  logic [10:0] walk_field_row;
  logic walk_ready;
  logic walk_over;
  logic walk_drop;
  logic walk_done;
  logic walk_read;
  logic [15:0] walk_len;
  logic [AREA_LEN_W:0] walk_start_word;
  logic [2:0] walk_start_byte;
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
  logic token_push;
  token_t token_in;
  logic token_ready;
  logic [DR_TOKEN_PTR_W-1:0] token_tail;
  logic release_push;
  logic release_ready;
  logic [RELQ_W-1:0] release_in;
  logic [RELQ_W-1:0] release_out;
  logic [RELQ_COUNT_W-1:0] release_count;
  logic skip_push;
  logic skip_ready;
  logic unused_counts;

  // queue levels are kept by the issuer's credit, and the release queue's feed and flag bits
  // were used at the push
  assign unused_counts = ^{release_count, listq_count, release_out[FEED_W:0]};

  // stream issuer
  jfh_gapbuf_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .feed_drain_act(feed_drain_act),
      .list_drain_state(list_drain_state),
      .drain_feed_busy(drain_feed_busy),
      .drain_store_read_valid(drain_store_read_valid),
      .drain_store_read_row(drain_store_read_row),
      .drain_store_read_tag(drain_store_read_tag),
      .store_drain_read_grant(store_drain_read_grant),
      .drain_link_valid(drain_link_valid),
      .drain_link_page(drain_link_page),
      .link_drain_grant(link_drain_grant),
      .link_drain_data_valid(link_drain_data_valid),
      .link_drain_next(link_drain_next),
      .issue_merge_stream_valid(stream_valid),
      .issue_merge_stream(stream_out),
      .merge_issue_stream_pop(stream_pop),
      .merge_issue_cur_valid(cur_valid_q),
      .merge_issue_cur_id(cur_q.id),
      .merge_issue_cur_feed(cur_q.feed),
      .merge_issue_finish(do_finish),
      .merge_issue_accepted(accepted_q),
      .merge_issue_progress(progress_q),
      .merge_issue_row_pop(listq_pop),
      .merge_issue_row_pop_id(head_id),
      .issue_merge_open(issue_open),
      .issue_merge_free(issuer_free_issue),
      .issue_merge_more(issue_more),
      .issue_merge_issued(cur_issued),
      .issue_merge_cursor(cur_cursor)
  );

  // Returned rows, one queue per list. The queue head is a register loaded straight from the
  // store's read data, and the header's end and row count are formed on the way in, so the
  // merger's decision starts from flops.
  for (genvar l = 0; l < 2; l++) begin : g_listq
    entry_t in_entry;
    logic unused_epoch;
    entry_t head_q;
    logic head_valid_q;
    logic head_free;
    logic store_take;
    logic store_push;
    entry_t [DR_LIST_ROWS-1:0] entry_q;
    logic [LISTQ_PTR_W-1:0] read_ptr_q;
    logic [LISTQ_COUNT_W-1:0] count_q;
    logic [LISTQ_PTR_W-1:0] peek_ptr;

    always_comb begin
      head_t hdr;
      hdr = row_head(store_drain_data[l]);
      in_entry.tag = store_drain_data_tag[l];
      in_entry.end_seq = hdr.seq + seq_t'(hdr.count);
      in_entry.rows = frame_rows(hdr.count, hdr.area_len);
      in_entry.marker = (hdr.count == '0);
      in_entry.row = store_drain_data[l];
      unused_epoch = hdr.epoch;
    end

    assign head_free  = !head_valid_q || listq_pop[l];
    assign store_take = head_free && (count_q != '0);
    assign store_push = store_drain_data_valid[l] && !(head_free && (count_q == '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
        read_ptr_q <= '0;
        count_q <= '0;
      end else begin
        if (head_free) begin
          head_valid_q <= (count_q != '0) || store_drain_data_valid[l];
        end
        if (store_take) begin
          read_ptr_q <= read_ptr_q + 1'b1;
        end
        if (store_push != store_take) begin
          count_q <= store_push ? count_q + 1'b1 : count_q - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (store_take) begin
        head_q <= entry_q[read_ptr_q];
      end else if (head_free && store_drain_data_valid[l]) begin
        head_q <= in_entry;
      end
      if (store_push) begin
        entry_q[read_ptr_q+LISTQ_PTR_W'(count_q)] <= in_entry;
      end
    end

    // next header behind a moving frame
    assign peek_ptr = read_ptr_q + LISTQ_PTR_W'(rows_left_q[l]) - 1'b1;
    assign peek_valid[l] = (rows_left_q[l] != '0) && (32'(rows_left_q[l]) <= 32'(count_q)) &&
        cur_valid_q && (entry_q[peek_ptr].tag[DR_TAG_W-1-:STREAM_ID_W] == cur_q.id);
    assign peek_seq[l] = seq_t'(entry_q[peek_ptr].row[0+:WORD_W]);

    assign listq_head_valid[l] = head_valid_q;
    assign listq_count[l] = count_q;

    // a row of a stream that has finished is dropped as it reaches the head
    always_comb begin
      dr_id_t tag_id;
      tag_id = head_q.tag[DR_TAG_W-1-:STREAM_ID_W];
      head_id[l] = tag_id;
      head_row[l] = head_q.row;
      head_pos[l] = '{
          page: head_q.tag[ROW_IDX_W+:PAGE_W],
          row: POS_ROW_W'(head_q.tag[0+:ROW_IDX_W])
      };
      head_id_is_cur[l] = listq_head_valid[l] && cur_valid_q && (tag_id == cur_q.id);
      head_id_dead[l] = listq_head_valid[l] && !issue_open[tag_id];
      head_hdr[l] = row_head(head_q.row);
      head_end[l] = head_q.end_seq;
      head_rows[l] = head_q.rows;
      head_marker[l] = head_q.marker;
    end
  end

  // merger: stream state seen from the issuer
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      cur_list[l] = list_drain_state[cur_q.feed][l];
      if (update_valid_q[l] && (update_feed_q == cur_q.feed)) begin
        cur_list[l].head  = update_pos_q[l];
        cur_list[l].known = update_known_q[l];
        cur_list[l].cache = update_cache_q[l];
      end
      rows_owed[l] = (cur_issued[l] != consumed_q[l]);
      avail[l] = cur_loaded_q && head_id_is_cur[l] && (rows_left_q[l] == '0);
      // nothing of this list in hand yet, but the issuer will fetch more
      pending[l] = !avail[l] && ((rows_left_q[l] != '0) || rows_owed[l] ||
          (issuer_free_issue && issue_more[l]));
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
      marker = head_marker[l];
      covered[l] = avail[l] &&
          (cur_q.act.silent || (epoch_ok && (marker ? seq_at_or_before(head_hdr[l].seq, point_q) :
                                             seq_at_or_before(head_end[l], point_q))));
      ready[l] = avail[l] && !cur_q.act.silent && epoch_ok && !marker &&
          seq_at_or_before(head_hdr[l].seq, point_q);
      complete[l] = dr_rows_t'(cur_issued[l] - consumed_q[l]) >= dr_rows_t'(head_rows[l]);
      acceptable[l] = complete[l] || issuer_free_issue;
      page_cross[l] = head_pos[l].page != held_page_q[l];
    end
  end

  // A decision on list 1 must not meet a page release of list 0's moving frame, or its header
  // row would stay queued. A walk drops rows whether or not the output rows have room.
  assign hold_release = cur_valid_q && (rows_left_q[0] != '0) && head_id_is_cur[0] &&
      (!emit_q[0] || outq_ready || (walk_q && !walk_list_q)) && page_cross[0];
  assign release_ok[0] = !page_cross[0] || release_ready;
  assign release_ok[1] = !page_cross[1] || (release_ready && !hold_release);

  assign ready_sel = ready[1] && !(ready[0] && seq_at_or_before(head_hdr[0].seq, head_hdr[1].seq));

  // The other list need not be waited for when its head header, held since the stream began or
  // read from the queue behind a moving frame, is higher, or when it holds nothing more.
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      hint_lower[l] = (ready_sel != l[0]) &&
          ((hint_valid_q[l] && !touched_q[l] && seq_at_or_before(head_hdr[!l[0]].seq, hint_seq_q[l])
           ) || (emit_busy[l] && peek_valid[l] &&
                 seq_at_or_before(head_hdr[!l[0]].seq, peek_seq[l])) || drained_after[l]);
    end
  end

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      emit_busy[l] = (rows_left_q[l] != '0) && emit_q[l];
      // the moving frame is the last one the list holds
      drained_after[l] = emit_busy[l] &&
          (dr_rows_t'(cur_issued[l] - consumed_q[l]) == dr_rows_t'(rows_left_q[l])) &&
          !(issuer_free_issue && issue_more[l]) &&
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

  assign sel_rows = head_rows[sel];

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
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      head_trimmed[l] = seq_before(head_hdr[l].seq, point_q);
      head_extends[l] = seq_before(point_q, head_end[l]);
      head_trim[l] = COUNT_W'(seq_t'(point_q - head_hdr[l].seq));
      head_accepted[l] = consumed_q[l] + dr_rows_t'(head_rows[l]);
    end
  end

  assign emit_trimmed = head_trimmed[sel];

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
      walk_left_q  <= head_trim[sel];
      walk_row_q   <= '0;
      walk_area_q  <= head_hdr[sel].area_len;
      walk_token_q <= token_tail;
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
          accepted_q[sel] <= head_accepted[sel];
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
      // A reload in mid-stream keeps the position of a list the stream has taken rows from,
      // because the list head it would load is where the stream began or last changed page.
      for (int l = 0; l < 2; l++) begin
        if (!touched_q[l]) begin
          next_pos_q[l] <= cur_list[l].head;
          held_page_q[l] <= cur_list[l].head.page;
          hint_valid_q[l] <= cur_list[l].has_page && (cur_list[l].head != cur_list[l].tail) &&
              cur_list[l].known;
          hint_seq_q[l] <= cur_list[l].cache.seq;
        end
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
    if (do_emit && head_extends[sel]) begin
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
    end else if (do_emit && head_extends[sel]) begin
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
    update_valid = '0;
    update_pos   = next_pos_q;
    update_known = '0;
    for (int l = 0; l < 2; l++) begin
      if (page_change[l]) begin
        update_valid[l] = 1'b1;
        update_pos[l]   = head_pos[l];
      end
    end
    if (do_finish && (cur_q.act.kind == ACT_RUN)) begin
      for (int l = 0; l < 2; l++) begin
        update_valid[l] = touched_q[l] || avail[l];
        update_known[l] = avail[l];
      end
    end
  end

  // The list state takes a head update a cycle after the decision, to keep the merger out of
  // the list write path. The merger's own view of the list is forwarded here, and the feed is
  // not picked again before the list state has caught up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= '0;
    end else begin
      update_valid_q <= update_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid != '0) begin
      update_feed_q <= cur_q.feed;
    end
    for (int l = 0; l < 2; l++) begin
      if (update_valid[l]) begin
        update_pos_q[l]   <= update_pos[l];
        update_known_q[l] <= update_known[l];
        update_cache_q[l] <= head_hdr[l];
      end
    end
  end

  assign drain_list_update_valid = update_valid_q;
  assign drain_list_update_feed = update_feed_q;
  assign drain_list_update_pos = update_pos_q;
  assign drain_list_update_known = update_known_q;
  assign drain_list_update_cache = update_cache_q;

  // pages the merger has passed go back
  assign release_push = (page_change != '0);
  assign release_in = {held_page_q[release_list], cur_q.feed, !cur_q.act.silent};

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

  // passes over the buffered list and GAP and SES records, for the hole counts of jfh_arb
  always_comb begin
    drain_feed_pass_valid = 1'b0;
    drain_feed_pass = '{
        feed: cur_q.feed,
        epoch: epoch_q,
        kind: PASS_GAP,
        loss: 1'b1,
        first: point_q,
        last_end: loss_target
    };
    if (do_loss) begin
      drain_feed_pass_valid = 1'b1;
    end else if (do_record && (cur_q.act.kind == ACT_GAP)) begin
      drain_feed_pass_valid = 1'b1;
      drain_feed_pass.loss = cur_q.act.loss;
      drain_feed_pass.first = cur_q.act.first;
      drain_feed_pass.last_end = cur_q.act.target;
    end else if (do_record && (cur_q.act.kind == ACT_SES)) begin
      drain_feed_pass_valid = 1'b1;
      drain_feed_pass.kind  = PASS_SES;
      drain_feed_pass.loss  = 1'b0;
    end else if ((do_emit || do_skip) && (sel == LIST_BUF) && !cur_q.act.silent) begin
      drain_feed_pass_valid = 1'b1;
      drain_feed_pass.kind = PASS_ENTRY;
      drain_feed_pass.loss = 1'b0;
      drain_feed_pass.epoch = head_hdr[LIST_BUF].epoch;
      drain_feed_pass.first = head_hdr[LIST_BUF].seq;
      drain_feed_pass.last_end = head_marker[LIST_BUF] ? head_hdr[LIST_BUF].seq :
          head_end[LIST_BUF];
    end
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
      token_in.trim = head_trimmed[sel] ? head_trim[sel] : '0;
      token_in.area_len = head_hdr[sel].area_len;
      token_in.set_point = head_extends[sel];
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
      token_in.value = WORD_W'(seq_t'(loss_target - point_q));
      token_in.set_point = 1'b1;
      token_in.point_epoch = epoch_q;
      token_in.point = loss_target;
    end else if (do_record && (cur_q.act.kind == ACT_GAP)) begin
      token_push = 1'b1;
      token_in.kind = SEG_GAP;
      token_in.loss = cur_q.act.loss;
      token_in.seq = cur_q.act.first;
      token_in.value = WORD_W'(seq_t'(cur_q.act.target - cur_q.act.first));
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

  // output records
  assign walk_start_byte = 3'(walk_pos_q + 16'd6);
  assign skip_push = do_skip && !cur_q.act.silent;

  jfh_gapbuf_emit u_emit (
      .clk(clk),
      .rst_n(rst_n),
      .merge_emit_token_valid(token_push),
      .merge_emit_token(token_in),
      .emit_merge_token_ready(token_ready),
      .emit_merge_token_tail(token_tail),
      .merge_emit_walk_done(walk_done),
      .merge_emit_walk_token(walk_token_q),
      .merge_emit_walk_start_word(walk_start_word),
      .merge_emit_walk_start_byte(walk_start_byte),
      .merge_emit_row_valid(outq_push),
      .merge_emit_row(head_row[outq_list]),
      .emit_merge_row_ready(outq_ready),
      .merge_emit_skip_valid(skip_push),
      .merge_emit_skip_feed(cur_q.feed),
      .emit_merge_skip_ready(skip_ready),
      .drain_feed_output(drain_feed_output),
      .drain_feed_dset_valid(drain_feed_dset_valid),
      .drain_feed_dset(drain_feed_dset),
      .drain_feed_loss_done(drain_feed_loss_done),
      .drain_feed_loss_done_feed(drain_feed_loss_done_feed),
      .gb_arb_drained_valid(gb_arb_drained_valid),
      .gb_arb_drained_feed(gb_arb_drained_feed),
      .gb_out_hdr_valid(gb_out_hdr_valid),
      .gb_out_hdr(gb_out_hdr),
      .out_gb_hdr_ready(out_gb_hdr_ready),
      .gb_out_word_valid(gb_out_word_valid),
      .gb_out_word(gb_out_word),
      .out_gb_word_ready(out_gb_word_ready)
  );

endmodule
