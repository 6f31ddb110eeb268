module jfh_gapbuf_issue
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input act_t  [NFEEDS-1:0]      feed_drain_act,
    input list_t [NFEEDS-1:0][1:0] list_drain_state,

    output logic [NFEEDS-1:0] drain_feed_busy,

    output logic [1:0]                 drain_store_read_valid,
    output logic [1:0][ROW_ADDR_W-1:0] drain_store_read_row,
    output logic [1:0][  DR_TAG_W-1:0] drain_store_read_tag,
    input  logic [1:0]                 store_drain_read_grant,

    output logic [       1:0]             drain_link_valid,
    output logic [       1:0][PAGE_W-1:0] drain_link_page,
    input  logic [       1:0]             link_drain_grant,
    input  logic [       1:0]             link_drain_data_valid,
    input  logic [PAGE_W-1:0]             link_drain_next,

    output logic                     issue_merge_stream_valid,
    output dr_stream_t               issue_merge_stream,
    input  logic                     merge_issue_stream_pop,
    input  logic                     merge_issue_cur_valid,
    input  dr_id_t                   merge_issue_cur_id,
    input  feed_t                    merge_issue_cur_feed,
    input  logic                     merge_issue_finish,
    input  dr_rows_t   [        1:0] merge_issue_accepted,
    input  logic                     merge_issue_progress,
    input  logic       [        1:0] merge_issue_row_pop,
    input  dr_id_t     [        1:0] merge_issue_row_pop_id,
    output logic       [STREAMS-1:0] issue_merge_open,
    output logic                     issue_merge_free,
    output logic       [        1:0] issue_merge_more,
    output dr_rows_t   [        1:0] issue_merge_issued,
    output pos_t       [        1:0] issue_merge_cursor
);

  localparam int LISTQ_COUNT_W = $clog2(DR_LIST_ROWS + 1);

  typedef enum logic [1:0] {
    I_IDLE,
    I_RUN,
    I_CLOSE
  } issuer_e;

  // issuer's last word on a stream that it has left
  typedef struct packed {
    dr_rows_t [1:0] issued;
    pos_t [1:0] cursor;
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
  dr_id_t issue_id_q;
  logic [1:0] issue_active_q;
  pos_t [1:0] cursor_q;
  pos_t [1:0] tail_q;
  dr_rows_t [1:0] issued_q;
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
  dr_rows_t [1:0] owe_diff;
  logic issue_open_q;
  logic share_used;
  logic want_close;
  logic close_done;
  logic issue_abandon;
  dr_id_t next_id;
  dr_id_t grant_id;
  logic next_id_clear;
  logic [STREAMS-1:0] open_q;
  logic [1:0][STREAMS-1:0][LISTQ_COUNT_W-1:0] id_rows_q;
  logic [1:0][STREAMS-1:0] id_grant;
  logic [1:0][STREAMS-1:0] id_pop;

  // stream handoff
  logic stream_push;
  dr_stream_t stream_in;
  logic stream_ready;
  logic [1:0] stream_count;
  stream_end_t [STREAMS-1:0] end_q;

  // feeds held by the issuer or the merger, and for two cycles after, so
  // their registered actions have caught up before they are picked again
  always_comb begin
    service = '0;
    if (issue_open_q) begin
      service[issue_feed_q] = 1'b1;
    end
    if (merge_issue_cur_valid) begin
      service[merge_issue_cur_feed] = 1'b1;
    end
    if (issue_merge_stream_valid) begin
      service[issue_merge_stream.feed] = 1'b1;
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

  // Rows are counted per stream id from the read grant until the merger pops them, and an id is
  // not taken again while a row of its previous stream is in flight, because that row would then
  // pass for one of the new stream's.
  assign next_id = issue_id_q + 1'b1;
  assign next_id_clear = (id_rows_q[0][next_id] == '0) && (id_rows_q[1][next_id] == '0);

  // issuer
  assign take = pick_valid_q && (issuer_q == I_IDLE) && stream_ready && (open_streams_q < 3'd2) &&
      next_id_clear;
  assign take_run = take && (pick_act_q.kind == ACT_RUN);
  assign grant_id = take_run ? next_id : issue_id_q;

  assign stream_push = take;
  assign stream_in = '{feed: pick_feed_q, id: next_id, act: pick_act_q};

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      at_page_end[l] = (cursor_q[l].row == POS_ROW_W'(PAGE_ROWS));
      more_to_issue[l] = issue_active_q[l] && (cursor_q[l] != tail_q[l]);
      // a stream's first rows are requested in the cycle it is taken
      view_cursor[l] = take_run ? list_drain_state[pick_feed_q][l].head : cursor_q[l];
      view_more[l] = take_run ? (list_drain_state[pick_feed_q][l].has_page &&
          (view_cursor[l] != list_drain_state[pick_feed_q][l].tail)) : more_to_issue[l];
      owe_diff[l] = merge_issue_accepted[l] - issued_q[l];
      owe_rows[l] = merge_issue_cur_valid && (merge_issue_cur_id == issue_id_q) &&
          (owe_diff[l] != '0) && !owe_diff[l][STREAM_ROWS_W-1];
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
        grant_id, l[0], view_cursor[l].page, view_cursor[l].row[ROW_IDX_W-1:0]
      };
      row_grant[l] = drain_store_read_valid[l] && store_drain_read_grant[l];
      drain_link_valid[l] = (issuer_q != I_IDLE) && !link_wait_q[l] && link_need[l];
      drain_link_page[l] = cursor_q[l].page;
    end
  end

  // a ready feed keeps the pair for a share of rows once it has made progress
  assign share_used = (32'(issued_q[0]) + 32'(issued_q[1]) >= DR_SHARE_ROWS) &&
      merge_issue_progress && merge_issue_cur_valid && (merge_issue_cur_id == issue_id_q);
  assign want_close = (issuer_q == I_RUN) && pick_valid_q && (share_used || (more_to_issue == '0));
  assign close_done = (issuer_q == I_CLOSE) && (owe_rows == '0);
  assign issue_abandon = merge_issue_finish && (merge_issue_cur_id == issue_id_q) &&
      (issuer_q != I_IDLE);

  // stream ids in flight and open streams
  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int id = 0; id < STREAMS; id++) begin
        id_grant[l][id] = row_grant[l] && (grant_id == dr_id_t'(id));
        id_pop[l][id]   = merge_issue_row_pop[l] && (merge_issue_row_pop_id[l] == dr_id_t'(id));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_rows_q <= '0;
      open_q <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        for (int id = 0; id < STREAMS; id++) begin
          if (id_grant[l][id] != id_pop[l][id]) begin
            id_rows_q[l][id] <= id_grant[l][id] ? id_rows_q[l][id] + 1'b1 : id_rows_q[l][id] - 1'b1;
          end
        end
      end
      if (take) begin
        open_q[next_id] <= 1'b1;
      end
      if (merge_issue_finish) begin
        open_q[merge_issue_cur_id] <= 1'b0;
      end
    end
  end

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
        if (row_grant[l] != merge_issue_row_pop[l]) begin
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
      if (take != merge_issue_finish) begin
        open_streams_q <= take ? open_streams_q + 1'b1 : open_streams_q - 1'b1;
      end

      case (issuer_q)
        I_IDLE: begin
          if (take) begin
            issue_id_q <= next_id;
            for (int l = 0; l < 2; l++) begin
              issued_q[l] <= dr_rows_t'(row_grant[l]);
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
      end else if (merge_issue_finish && (merge_issue_cur_id == issue_id_q)) begin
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
      end_q[next_id].issued <= '0;
      end_q[next_id].cursor <= '0;
    end
    if (close_done) begin
      end_q[issue_id_q].issued <= issued_q;
      end_q[issue_id_q].cursor <= cursor_q;
    end
  end

  jfh_fifo #(
      .WIDTH($bits(dr_stream_t)),
      .DEPTH(2)
  ) u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stream_push),
      .in_ready(stream_ready),
      .in_data(stream_in),
      .out_valid(issue_merge_stream_valid),
      .out_ready(merge_issue_stream_pop),
      .out_data(issue_merge_stream),
      .count(stream_count)
  );

  // stream state seen from the merger
  logic issuer_on_cur;
  logic unused_count;

  assign unused_count = ^stream_count;

  always_comb begin
    issuer_on_cur = merge_issue_cur_valid && (issuer_q != I_IDLE) &&
        (issue_id_q == merge_issue_cur_id);
    issue_merge_free = issuer_on_cur && (issuer_q == I_RUN);
    for (int l = 0; l < 2; l++) begin
      issue_merge_issued[l] = issuer_on_cur ? issued_q[l] : end_q[merge_issue_cur_id].issued[l];
      issue_merge_cursor[l] = issuer_on_cur ? cursor_q[l] : end_q[merge_issue_cur_id].cursor[l];
    end
  end

  assign issue_merge_open = open_q;
  assign issue_merge_more = more_to_issue;

endmodule
