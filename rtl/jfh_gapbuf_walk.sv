module jfh_gapbuf_walk
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic      drain_walk_start,
    input  feed_t     drain_walk_feed,
    input  jfh_list_e drain_walk_list,
    output logic      walk_drain_idle,
    output feed_t     walk_drain_feed,

    input list_t [NFEEDS-1:0][1:0] list_walk_state,
    input seq_t  [NFEEDS-1:0]      feed_walk_point,
    input logic  [NFEEDS-1:0]      feed_walk_epoch,

    output logic                  walk_store_read_valid,
    output logic [ROW_ADDR_W-1:0] walk_store_read_row,
    output logic [  WK_TAG_W-1:0] walk_store_read_tag,
    input  logic                  store_walk_read_grant,
    input  logic                  store_walk_data_valid,
    input  logic [  WK_TAG_W-1:0] store_walk_data_tag,
    input  logic [     ROW_W-1:0] store_walk_data,

    output logic              walk_link_valid,
    output logic [PAGE_W-1:0] walk_link_page,
    input  logic              link_walk_grant,
    input  logic              link_walk_data_valid,
    input  logic [PAGE_W-1:0] link_walk_next,

    output logic               walk_release_valid,
    output logic  [PAGE_W-1:0] walk_release_page,
    input  logic               release_walk_ready,
    output logic               walk_rsv_release_valid,
    output feed_t              walk_rsv_release_feed,

    output logic  walk_drain_skip_valid,
    output feed_t walk_drain_skip_feed,
    input  logic  drain_walk_skip_ready,

    output logic      walk_list_update_valid,
    output feed_t     walk_list_update_feed,
    output jfh_list_e walk_list_update_list,
    output pos_t      walk_list_update_pos,
    output logic      walk_list_update_known,
    output head_t     walk_list_update_cache
);

  localparam int INFLIGHT_MAX = 4;
  localparam int INFLIGHT_W = $clog2(INFLIGHT_MAX + 1);
  localparam int RELQ_DEPTH = 4;
  localparam int RELQ_COUNT_W = $clog2(RELQ_DEPTH + 1);
  localparam int SKIPQ_DEPTH = 4;
  localparam int SKIPQ_COUNT_W = $clog2(SKIPQ_DEPTH + 1);

  typedef enum logic [1:0] {
    K_IDLE,
    K_RUN,
    K_DRAIN
  } walk_e;

  walk_e state_q;
  feed_t feed_q;
  jfh_list_e list_q;
  pos_t cursor_q;
  logic stopped_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic link_wait_q;
  logic link_have_q;
  logic [PAGE_W-1:0] link_page_q;
  logic [PAGE_W-1:0] link_next_q;
  logic first_q;
  logic [PAGE_W-1:0] page_q;
  logic [FRAME_ROWS_W-1:0] rows_left_q;

  pos_t live_tail;
  logic at_page_end;
  logic cross_now;
  logic issue_ok;
  logic row_grant;
  logic row_in;
  pos_t tag_pos;
  head_t parsed_head;
  seq_t parsed_end;
  logic header;
  logic skip;
  logic stop;
  logic finish;
  logic release_push;
  logic release_ready_unused;
  logic [RELQ_COUNT_W-1:0] release_count;
  logic skip_ready;
  logic [SKIPQ_COUNT_W-1:0] skip_count_unused;


  assign live_tail = list_walk_state[feed_q][list_q].tail;
  assign at_page_end = (cursor_q.row == POS_ROW_W'(PAGE_ROWS));
  assign walk_drain_idle = (state_q == K_IDLE);
  assign walk_drain_feed = feed_q;

  // row reads ahead of the parse
  assign issue_ok = (state_q == K_RUN) && !stopped_q && !at_page_end &&
      (cursor_q != live_tail) && (32'(inflight_q) < INFLIGHT_MAX) &&
      (32'(release_count) < RELQ_DEPTH - 2);
  assign walk_store_read_valid = issue_ok;
  assign walk_store_read_row = row_addr(cursor_q);
  assign walk_store_read_tag = {cursor_q.page, cursor_q.row[ROW_IDX_W-1:0]};
  assign row_grant = issue_ok && store_walk_read_grant;

  assign walk_link_valid = (state_q == K_RUN) && !stopped_q && !link_wait_q &&
      !(link_have_q && link_page_q == cursor_q.page) && (cursor_q.page != live_tail.page);
  assign walk_link_page = cursor_q.page;
  assign cross_now = (state_q == K_RUN) && at_page_end && link_have_q &&
      (link_page_q == cursor_q.page);

  // parse of returned rows
  assign row_in = store_walk_data_valid;
  assign tag_pos = '{
          page: store_walk_data_tag[ROW_IDX_W+:PAGE_W],
          row: POS_ROW_W'(store_walk_data_tag[ROW_IDX_W-1:0])
      };
  assign parsed_head = '{
          seq: seq_t'(store_walk_data[0+:WORD_W]),
          count: store_walk_data[2*WORD_W+:COUNT_W],
          area_len: store_walk_data[2*WORD_W+16+:AREA_LEN_W],
          epoch: store_walk_data[2*WORD_W+32]
      };
  assign parsed_end = parsed_head.seq + seq_t'(parsed_head.count);
  assign header = row_in && !stopped_q && (rows_left_q == '0);

  always_comb begin
    logic covered;
    covered = (parsed_head.epoch == feed_walk_epoch[feed_q]) && (
        ((parsed_head.count == '0) && seq_at_or_before(parsed_head.seq, feed_walk_point[feed_q])) ||
        ((parsed_head.count != '0) && seq_at_or_before(parsed_end, feed_walk_point[feed_q])));
    skip = header && covered && skip_ready;
    stop = header && !(covered && skip_ready);
  end

  assign finish = (state_q == K_DRAIN) && (inflight_q == '0) && !row_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= K_IDLE;
      stopped_q <= 1'b0;
      inflight_q <= '0;
      link_wait_q <= 1'b0;
      link_have_q <= 1'b0;
      first_q <= 1'b1;
      rows_left_q <= '0;
    end else begin
      if (row_grant != row_in) begin
        inflight_q <= row_grant ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
      if (walk_link_valid && link_walk_grant) begin
        link_wait_q <= 1'b1;
        link_have_q <= 1'b0;
      end
      if (link_wait_q && link_walk_data_valid) begin
        link_wait_q <= 1'b0;
        link_have_q <= 1'b1;
      end
      if (cross_now) begin
        link_have_q <= 1'b0;
      end
      if (row_in && !stopped_q) begin
        first_q <= 1'b0;
        if (rows_left_q != '0) begin
          rows_left_q <= rows_left_q - 1'b1;
        end else if (skip) begin
          rows_left_q <= frame_rows(parsed_head.count, parsed_head.area_len) - 1'b1;
        end
      end
      if (stop) begin
        stopped_q <= 1'b1;
      end
      case (state_q)
        K_IDLE: begin
          if (drain_walk_start) begin
            state_q <= K_RUN;
            stopped_q <= 1'b0;
            first_q <= 1'b1;
            rows_left_q <= '0;
            link_have_q <= 1'b0;
          end
        end
        K_RUN: begin
          if (stopped_q || stop || (cursor_q == live_tail && !row_grant)) begin
            state_q <= K_DRAIN;
          end
        end
        K_DRAIN: begin
          if (finish && !link_wait_q) begin
            state_q <= K_IDLE;
          end
        end
        default: state_q <= K_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == K_IDLE && drain_walk_start) begin
      feed_q   <= drain_walk_feed;
      list_q   <= drain_walk_list;
      cursor_q <= list_walk_state[drain_walk_feed][drain_walk_list].head;
    end
    if (row_grant) begin
      cursor_q.row <= cursor_q.row + 1'b1;
    end
    if (walk_link_valid && link_walk_grant) begin
      link_page_q <= cursor_q.page;
    end
    if (link_wait_q && link_walk_data_valid) begin
      link_next_q <= link_walk_next;
    end
    if (cross_now) begin
      cursor_q <= '{page: link_next_q, row: '0};
    end
    if (row_in && !stopped_q) begin
      page_q <= tag_pos.page;
    end
  end

  // pages behind the walk return as it crosses them
  assign release_push = row_in && !stopped_q && !first_q && (tag_pos.page != page_q);

  jfh_fifo #(
      .WIDTH(PAGE_W),
      .DEPTH(RELQ_DEPTH)
  ) u_release (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(release_push),
      .in_ready(release_ready_unused),
      .in_data(page_q),
      .out_valid(walk_release_valid),
      .out_ready(release_walk_ready),
      .out_data(walk_release_page),
      .count(release_count)
  );
  assign walk_rsv_release_valid = release_push;
  assign walk_rsv_release_feed  = feed_q;

  jfh_fifo #(
      .WIDTH(FEED_W),
      .DEPTH(SKIPQ_DEPTH)
  ) u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(skip),
      .in_ready(skip_ready),
      .in_data(feed_q),
      .out_valid(walk_drain_skip_valid),
      .out_ready(drain_walk_skip_ready),
      .out_data(walk_drain_skip_feed),
      .count(skip_count_unused)
  );

  // head at the first frame it cannot skip, or at the tail
  always_comb begin
    walk_list_update_valid = stop;
    walk_list_update_feed  = feed_q;
    walk_list_update_list  = list_q;
    walk_list_update_pos   = tag_pos;
    walk_list_update_known = 1'b1;
    walk_list_update_cache = parsed_head;
    if (finish && !link_wait_q && !stopped_q) begin
      walk_list_update_valid = 1'b1;
      walk_list_update_pos   = cursor_q;
      walk_list_update_known = 1'b0;
    end else if (release_push && !stop) begin
      walk_list_update_valid = 1'b1;
      walk_list_update_known = 1'b0;
    end
  end

endmodule
