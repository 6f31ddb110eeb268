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
    input session_t [NFEEDS-1:0]      feed_drain_session,
    input logic     [NFEEDS-1:0]      feed_drain_loss_stop,
    input logic     [NFEEDS-1:0]      feed_drain_plain,
    input seq_t     [NFEEDS-1:0]      feed_drain_loss_first,
    input logic     [NFEEDS-1:0][1:0] list_drain_walk_ok,

    output logic      drain_walk_start,
    output feed_t     drain_walk_feed,
    output jfh_list_e drain_walk_list,
    input  logic      walk_drain_idle,
    input  feed_t     walk_drain_feed,
    input  logic      walk_drain_skip_valid,
    input  feed_t     walk_drain_skip_feed,
    output logic      drain_walk_skip_ready,

    output logic      [NFEEDS-1:0] drain_feed_busy,
    output logic                   drain_feed_dset_valid,
    output jfh_dset_t              drain_feed_dset,
    output logic                   drain_feed_loss_issued,
    output feed_t                  drain_feed_loss_issued_feed,
    output logic                   drain_feed_loss_done,
    output feed_t                  drain_feed_loss_done_feed,
    output logic                   drain_feed_mode_done,
    output logic                   drain_feed_mode_ses,
    output feed_t                  drain_feed_mode_feed,
    output logic                   drain_list_update_valid,
    output feed_t                  drain_list_update_feed,
    output jfh_list_e              drain_list_update_list,
    output pos_t                   drain_list_update_pos,
    output logic                   drain_list_update_known,
    output head_t                  drain_list_update_cache,

    output logic                  drain_store_read_valid,
    output logic [ROW_ADDR_W-1:0] drain_store_read_row,
    output logic [  DR_TAG_W-1:0] drain_store_read_tag,
    input  logic                  store_drain_read_grant,
    input  logic                  store_drain_data_valid,
    input  logic [  DR_TAG_W-1:0] store_drain_data_tag,
    input  logic [     ROW_W-1:0] store_drain_data,

    output logic              drain_link_valid,
    output logic [PAGE_W-1:0] drain_link_page,
    input  logic              link_drain_grant,
    input  logic              link_drain_data_valid,
    input  logic [PAGE_W-1:0] link_drain_next,

    output logic  [1:0]             drain_release_valid,
    output logic  [1:0][PAGE_W-1:0] drain_release_page,
    input  logic  [1:0]             release_drain_ready,
    output logic  [1:0]             drain_rsv_release_valid,
    output feed_t [1:0]             drain_rsv_release_feed,

    output logic         gb_arb_drained_valid,
    output feed_t        gb_arb_drained_feed,
    output logic         gb_out_hdr_valid,
    output jfh_seg_hdr_t gb_out_hdr,
    input  logic         out_gb_hdr_ready,
    output logic         gb_out_word_valid,
    output jfh_word_t    gb_out_word,
    input  logic         out_gb_word_ready
);

  localparam int ROWQ_COUNT_W = $clog2(DR_PREFETCH_ROWS + 1);
  localparam int INFLIGHT_W = $clog2(DR_PREFETCH_ROWS + 1);
  localparam int RELQ_DEPTH = 8;
  localparam int RELQ_COUNT_W = $clog2(RELQ_DEPTH + 1);
  localparam int RELQ_LIMIT = RELQ_DEPTH - DR_PREFETCH_ROWS / PAGE_ROWS - 2;
  localparam int RELQ_W = PAGE_W + FEED_W + 1;
  localparam int SKIPQ_COUNT_W = $clog2(5);
  localparam int START_W = FEED_W + 3 + STREAM_ID_W;
  localparam int END_W = STREAM_ROWS_W + $bits(pos_t);
  localparam int DESC_COUNT_W = $clog2(3);
  localparam int CHAIN_LIMIT = 1;
  localparam int CHAIN_COUNT_W = $clog2(CHAIN_LIMIT + 1);

  typedef enum logic [2:0] {
    I_SELECT,
    I_ACT,
    I_ADVANCE,
    I_ROWS,
    I_PEEK,
    I_STREAM,
    I_FINISH
  } issuer_e;

  typedef enum logic [1:0] {
    P_IDLE,
    P_ACTIVE,
    P_STOPPED
  } parser_e;

  typedef enum logic {
    E_HDR,
    E_WORDS
  } emitter_e;

  // issuer state
  issuer_e issuer_q;
  logic [FEED_W-1:0] rr_q;
  feed_t feed_q;
  act_t act_q;
  pos_t head_q;
  logic [FRAME_ROWS_W-1:0] act_rows_q;
  logic contention_q;
  logic chained_q;
  logic [CHAIN_COUNT_W-1:0] chains_q;
  pos_t cursor_q;
  logic [FRAME_ROWS_W-1:0] rows_left_q;
  logic [STREAM_ROWS_W-1:0] issued_q;
  logic [STREAM_ID_W-1:0] stream_id_q;
  logic peek_after_q;
  logic stop_seen_q;
  logic link_wait_q;
  logic link_have_q;
  logic [PAGE_W-1:0] link_page_q;
  logic [PAGE_W-1:0] link_next_q;
  logic [INFLIGHT_W-1:0] inflight_q;

  // parser state
  parser_e parser_q;
  feed_t parse_feed_q;
  jfh_list_e parse_list_q;
  logic parse_silent_q;
  logic parse_chain_q;
  logic [STREAM_ROWS_W-1:0] parsed_q;
  logic parse_first_q;
  logic [PAGE_W-1:0] parse_page_q;
  logic [FRAME_ROWS_W-1:0] parse_rows_left_q;
  logic parse_output_q;
  logic parse_emitted_q;
  seq_t parse_point_q;
  logic parse_epoch_q;

  // emitter state
  emitter_e emitter_q;
  logic [AREA_LEN_W:0] word_index_q;
  logic [1:0] slot_q;
  logic eos_q;
  logic drained_valid_q;
  feed_t drained_feed_q;

  logic [NFEEDS-1:0] candidates;
  logic pick_valid;
  feed_t pick;
  logic take_pick;
  logic other_waiting;
  logic chain_take;
  logic parse_chain;
  logic walk_clash_issuer;
  logic walk_clash_parser;
  pos_t issue_pos;
  pos_t live_tail;
  logic room;
  logic at_page_end;
  logic cross_now;
  logic issue_ok;
  logic row_grant;
  logic issue_final;
  logic parse_event;
  logic issuer_blocked;

  localparam int TOKEN_PTR_W = $clog2(DR_TOKENS);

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
  logic row_push;
  logic row_ready_unused;
  logic row_valid;
  logic [ROW_W-1:0] row_out;
  logic row_pop;
  logic [ROWQ_COUNT_W-1:0] row_count;
  logic [1:0] release_push;
  logic [1:0][RELQ_W-1:0] release_in;
  logic [1:0] release_ready;
  logic unused_release;
  logic [1:0][RELQ_W-1:0] release_out;
  logic [1:0][RELQ_COUNT_W-1:0] release_count;
  logic skip_push;
  feed_t skip_in;
  logic skip_ready;
  logic skip_valid;
  feed_t skip_feed;
  logic skip_pop;
  logic [SKIPQ_COUNT_W-1:0] skip_count_unused;
  logic start_push;
  logic start_ready;
  logic start_valid;
  logic [START_W-1:0] start_out;
  logic start_pop;
  logic [1:0][START_W-1:0] start_entry_q;
  logic [1:0] start_entry_valid_q;
  logic start_head_q;
  logic start_tail_q;
  logic end_push;
  logic end_ready;
  logic end_valid;
  logic [END_W-1:0] end_out;
  logic end_pop;
  logic [DESC_COUNT_W-1:0] end_count_unused;

  logic row_in;
  logic tag_final;
  logic [STREAM_ID_W-1:0] tag_id;
  pos_t tag_pos;
  head_t parsed_head;
  seq_t parsed_end;
  logic parse_header;
  logic parse_stop;
  logic parse_skip;
  logic parse_emit;
  logic parse_finish;
  logic other_blocks;
  logic hdr_take;
  logic emit_drained;
  logic [AREA_LEN_W:0] frame_words;

  // feed choice, round robin over feeds with an action
  always_comb begin
    for (int f = 0; f < NFEEDS; f++) begin
      candidates[f] = (feed_drain_act[f].kind != ACT_NONE);
    end
    pick_valid = 1'b0;
    pick = '0;
    for (int k = 0; k < NFEEDS; k++) begin
      logic [FEED_W-1:0] f;
      f = rr_q + FEED_W'(k);
      if (!pick_valid && candidates[f]) begin
        pick_valid = 1'b1;
        pick = feed_t'(f);
      end
    end
  end

  assign other_waiting = (candidates & ~(NFEEDS'(1) << feed_q)) != '0;

  // next stream of the same feed
  // A stream that ends with no other feed waiting goes straight on to the feed's
  // other list, and the parser keeps its running D, so the list switch does not
  // wait for the last record's handover and a new action. The chain limit bounds
  // the time a feed can hold its drain while nothing is ready.
  always_comb begin
    logic other_nonempty;
    other_nonempty = list_drain_state[feed_q][!act_q.list].has_page &&
        (list_drain_state[feed_q][!act_q.list].head != list_drain_state[feed_q][!act_q.list].tail);
    chain_take = end_push && (32'(chains_q) < CHAIN_LIMIT) && !act_q.silent && feed_drain_plain[feed_q] &&
        ((act_q.kind == ACT_FRAME) || (act_q.kind == ACT_FETCH) || (act_q.kind == ACT_SKIP)) &&
        !other_waiting && other_nonempty &&
        !(!walk_drain_idle && (walk_drain_feed == feed_q));
  end

  assign take_pick = pick_valid && ((issuer_q == I_SELECT) || end_push) && !chain_take;

  assign live_tail = list_drain_state[feed_q][act_q.list].tail;
  assign room = (32'(row_count) + 32'(inflight_q)) < DR_PREFETCH_ROWS &&
      (32'(release_count[1]) <= RELQ_LIMIT);
  assign at_page_end = (cursor_q.row == POS_ROW_W'(PAGE_ROWS));

  // page change ahead of the cursor
  // The issuer releases pages it passes before the first row of a stream, and
  // the parser releases pages between rows, so a stopped stream frees nothing
  // past its stop point.
  assign cross_now = at_page_end && link_have_q && (link_page_q == cursor_q.page) &&
      release_ready[0] &&
      ((issuer_q == I_ADVANCE) || (issuer_q == I_ROWS) || (issuer_q == I_PEEK) ||
       (issuer_q == I_STREAM && !stop_seen_q));

  always_comb begin
    issue_ok = 1'b0;
    issue_final = 1'b0;
    case (issuer_q)
      I_ACT: begin
        issue_ok = !issuer_blocked && (act_q.kind == ACT_FRAME) && contention_q &&
            (head_q.row != POS_ROW_W'(PAGE_ROWS)) && room;
      end
      I_ROWS:   issue_ok = (rows_left_q != '0) && !at_page_end && room;
      I_PEEK: begin
        issue_ok = !at_page_end && (cursor_q != live_tail) && room;
        issue_final = 1'b1;
      end
      I_STREAM: issue_ok = !stop_seen_q && !at_page_end && (cursor_q != live_tail) && room;
      default:  ;
    endcase
  end

  assign issue_pos = (issuer_q == I_ACT) ? head_q : cursor_q;
  assign drain_store_read_valid = issue_ok;
  assign drain_store_read_row = row_addr(issue_pos);
  assign drain_store_read_tag = {
    issue_final, stream_id_q, issue_pos.page, issue_pos.row[ROW_IDX_W-1:0]
  };
  assign row_grant = issue_ok && store_drain_read_grant;

  // link prefetch for the page under the cursor
  assign drain_link_valid = !link_wait_q && !(link_have_q && link_page_q == cursor_q.page) &&
      (cursor_q.page != live_tail.page) &&
      ((issuer_q == I_ADVANCE) || (issuer_q == I_ROWS) || (issuer_q == I_PEEK) ||
       (issuer_q == I_STREAM));
  assign drain_link_page = cursor_q.page;

  // issuer events wait for a cycle without parser events
  assign parse_event = row_in || parse_finish;
  assign issuer_blocked = (issuer_q == I_ACT) && ((parse_event && !chained_q) ||
      ((act_q.kind == ACT_GAP || act_q.kind == ACT_SES) && !token_ready) ||
      ((act_q.kind == ACT_SKIP) && contention_q && !act_q.silent && !skip_ready) ||
      ((act_q.kind == ACT_FRAME || act_q.kind == ACT_SKIP || act_q.kind == ACT_FETCH) &&
       !start_ready));

  // issuer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuer_q <= I_SELECT;
      rr_q <= '0;
      stream_id_q <= '0;
      stop_seen_q <= 1'b0;
      link_wait_q <= 1'b0;
      link_have_q <= 1'b0;
      inflight_q <= '0;
      issued_q <= '0;
      peek_after_q <= 1'b0;
      contention_q <= 1'b0;
      chained_q <= 1'b0;
      chains_q <= '0;
    end else begin
      if (row_grant != row_in) begin
        inflight_q <= row_grant ? inflight_q + 1'b1 : inflight_q - 1'b1;
      end
      if (row_grant && issuer_q != I_ACT) begin
        issued_q <= issued_q + 1'b1;
      end
      if (drain_link_valid && link_drain_grant) begin
        link_wait_q <= 1'b1;
        link_have_q <= 1'b0;
      end
      if (link_wait_q && link_drain_data_valid) begin
        link_wait_q <= 1'b0;
        link_have_q <= 1'b1;
      end
      if (cross_now) begin
        link_have_q <= 1'b0;
      end
      if (parse_stop && (tag_id == stream_id_q)) begin
        stop_seen_q <= 1'b1;
      end

      if (take_pick) begin
        rr_q <= (32'(pick) == NFEEDS - 1) ? '0 : FEED_W'(pick + 1'b1);
        contention_q <= (candidates & ~(NFEEDS'(1) << pick)) != '0;
        chained_q <= 1'b0;
        chains_q <= '0;
      end
      if (chain_take) begin
        contention_q <= 1'b0;
        chained_q <= 1'b1;
        chains_q <= chains_q + 1'b1;
      end
      case (issuer_q)
        I_SELECT: begin
          if (take_pick) begin
            issuer_q <= I_ACT;
          end
        end
        I_ACT: begin
          if (!issuer_blocked) begin
            issued_q <= STREAM_ROWS_W'(row_grant);
            stop_seen_q <= 1'b0;
            link_have_q <= 1'b0;
            peek_after_q <= 1'b0;
            case (act_q.kind)
              ACT_FRAME: begin
                if (contention_q) begin
                  issuer_q <= (row_grant && (act_rows_q == FRAME_ROWS_W'(1))) ? I_PEEK : I_ROWS;
                  peek_after_q <= 1'b1;
                end else begin
                  issuer_q <= I_STREAM;
                end
              end
              ACT_SKIP:  issuer_q <= (contention_q && !act_q.silent) ? I_ADVANCE : I_STREAM;
              ACT_FETCH: issuer_q <= contention_q ? I_PEEK : I_STREAM;
              default:   issuer_q <= I_SELECT;
            endcase
          end
        end
        I_ADVANCE: begin
          if (rows_left_q == '0) begin
            issuer_q <= (cursor_q == live_tail) ? I_FINISH : I_PEEK;
          end
        end
        I_ROWS: begin
          if (rows_left_q == '0 || (rows_left_q == FRAME_ROWS_W'(1) && row_grant)) begin
            issuer_q <= I_FINISH;
            if (peek_after_q) begin
              issuer_q <= I_PEEK;
            end
          end
        end
        I_PEEK: begin
          if (row_grant || (cursor_q == live_tail)) begin
            issuer_q <= I_FINISH;
          end
        end
        I_STREAM: begin
          if (stop_seen_q || (parse_stop && tag_id == stream_id_q) ||
              (cursor_q == live_tail && !row_grant)) begin
            issuer_q <= I_FINISH;
          end
        end
        I_FINISH: begin
          if (end_push) begin
            stream_id_q <= stream_id_q + 1'b1;
            issuer_q <= (take_pick || chain_take) ? I_ACT : I_SELECT;
          end
        end
        default: issuer_q <= I_SELECT;
      endcase
    end
  end

  // a peek after a frame is issued only when the list holds another frame
  always_ff @(posedge clk) begin
    if (chain_take) begin
      act_q <= '{
          kind: ACT_FRAME,
          list: jfh_list_e'(!act_q.list),
          silent: 1'b0,
          loss: 1'b0,
          gap_count: '0,
          target: '0
      };
      head_q <= list_drain_state[feed_q][!act_q.list].head;
    end
    if (take_pick) begin
      feed_q <= pick;
      act_q <= feed_drain_act[pick];
      head_q <= list_drain_state[pick][feed_drain_act[pick].list].head;
      act_rows_q <= frame_rows(
          list_drain_state[pick][feed_drain_act[pick].list].cache.count,
          list_drain_state[pick][feed_drain_act[pick].list].cache.area_len
      );
    end
    if (issuer_q == I_ACT) begin
      cursor_q <= head_q;
      rows_left_q <= act_rows_q;
    end
    if (row_grant && issuer_q == I_ACT) begin
      cursor_q.row <= head_q.row + 1'b1;
      rows_left_q  <= act_rows_q - 1'b1;
    end else if (row_grant) begin
      cursor_q.row <= cursor_q.row + 1'b1;
      if (issuer_q == I_ROWS) begin
        rows_left_q <= rows_left_q - 1'b1;
      end
    end
    if (issuer_q == I_ADVANCE && rows_left_q != '0 && !at_page_end) begin
      if (32'(rows_left_q) <= PAGE_ROWS - 32'(cursor_q.row)) begin
        cursor_q.row <= cursor_q.row + POS_ROW_W'(rows_left_q);
        rows_left_q  <= '0;
      end else begin
        cursor_q.row <= POS_ROW_W'(PAGE_ROWS);
        rows_left_q  <= rows_left_q - FRAME_ROWS_W'(POS_ROW_W'(PAGE_ROWS) - cursor_q.row);
      end
    end
    if (drain_link_valid && link_drain_grant) begin
      link_page_q <= cursor_q.page;
    end
    if (link_wait_q && link_drain_data_valid) begin
      link_next_q <= link_drain_next;
    end
    if (cross_now) begin
      cursor_q <= '{page: link_next_q, row: '0};
    end
  end

  // stream descriptors for the parser
  assign start_push = (issuer_q == I_ACT) && !issuer_blocked &&
      ((act_q.kind == ACT_FRAME) || (act_q.kind == ACT_FETCH) || (act_q.kind == ACT_SKIP));

  // start queue, open so that feeds of streams not yet parsed stay busy
  assign start_ready = !start_entry_valid_q[start_tail_q];
  assign start_valid = start_entry_valid_q[start_head_q];
  assign start_out = start_entry_q[start_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_entry_valid_q <= '0;
      start_head_q <= 1'b0;
      start_tail_q <= 1'b0;
    end else begin
      if (start_push && start_ready) begin
        start_entry_valid_q[start_tail_q] <= 1'b1;
        start_tail_q <= !start_tail_q;
      end
      if (start_pop) begin
        start_entry_valid_q[start_head_q] <= 1'b0;
        start_head_q <= !start_head_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_push && start_ready) begin
      start_entry_q[start_tail_q] <= {feed_q, act_q.list, act_q.silent, chained_q, stream_id_q};
    end
  end

  assign end_push = (issuer_q == I_FINISH) && end_ready && !link_wait_q;

  jfh_fifo #(
      .WIDTH(END_W),
      .DEPTH(2)
  ) u_end (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(end_push),
      .in_ready(end_ready),
      .in_data({issued_q, cursor_q}),
      .out_valid(end_valid),
      .out_ready(end_pop),
      .out_data(end_out),
      .count(end_count_unused)
  );

  // parser of returned rows, in issue order
  assign row_in = store_drain_data_valid;
  assign tag_final = store_drain_data_tag[DR_TAG_W-1];
  assign tag_id = store_drain_data_tag[DR_TAG_W-2-:STREAM_ID_W];
  assign tag_pos = '{
          page: store_drain_data_tag[ROW_IDX_W+:PAGE_W],
          row: POS_ROW_W'(store_drain_data_tag[ROW_IDX_W-1:0])
      };
  assign parsed_head = '{
          seq: seq_t'(store_drain_data[0+:WORD_W]),
          count: store_drain_data[2*WORD_W+:COUNT_W],
          area_len: store_drain_data[2*WORD_W+16+:AREA_LEN_W],
          epoch: store_drain_data[2*WORD_W+32]
      };
  assign parsed_end = parsed_head.seq + seq_t'(parsed_head.count);
  assign parse_header = row_in && (parser_q == P_ACTIVE) && (parse_rows_left_q == '0);

  always_comb begin
    list_t other;
    logic  other_nonempty;
    other = list_drain_state[parse_feed_q][!parse_list_q];
    other_nonempty = other.has_page && (other.head != other.tail);
    other_blocks = other_nonempty && (!other.known ||
        ((other.cache.epoch == parse_epoch_q) && seq_before(other.cache.seq, parsed_head.seq)));
  end

  // header decisions
  always_comb begin
    parse_stop = 1'b0;
    parse_skip = 1'b0;
    parse_emit = 1'b0;
    if (parse_header) begin
      if (tag_final) begin
        parse_stop = 1'b1;
      end else if (parse_silent_q) begin
        parse_skip = 1'b1;
      end else if (parsed_head.epoch != parse_epoch_q) begin
        parse_stop = 1'b1;
      end else if (feed_drain_loss_stop[parse_feed_q] && seq_at_or_before(
              feed_drain_loss_first[parse_feed_q], parse_point_q
          )) begin
        parse_stop = 1'b1;
      end else if (((parsed_head.count == '0) && seq_at_or_before(
              parsed_head.seq, parse_point_q
          )) || ((parsed_head.count != '0) && seq_at_or_before(
              parsed_end, parse_point_q
          ))) begin
        parse_skip = skip_ready;
        parse_stop = !skip_ready;
      end else if (seq_at_or_before(
              parsed_head.seq, parse_point_q
          ) && !other_blocks && token_ready &&
              !(parse_emitted_q && ((candidates & ~(NFEEDS'(1) << parse_feed_q)) != '0))) begin
        parse_emit = 1'b1;
      end else begin
        parse_stop = 1'b1;
      end
    end
  end

  assign parse_finish = (parser_q != P_IDLE) && end_valid &&
      ((parsed_q + STREAM_ROWS_W'(row_in)) == end_out[END_W-1-:STREAM_ROWS_W]);
  assign end_pop = parse_finish;
  assign start_pop = (parser_q == P_IDLE) && start_valid;
  assign parse_chain = start_out[STREAM_ID_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parser_q <= P_IDLE;
      parsed_q <= '0;
      parse_first_q <= 1'b1;
      parse_rows_left_q <= '0;
      parse_output_q <= 1'b0;
      parse_emitted_q <= 1'b0;
    end else begin
      case (parser_q)
        P_IDLE: begin
          if (start_pop) begin
            parser_q <= P_ACTIVE;
            parsed_q <= '0;
            parse_first_q <= 1'b1;
            parse_rows_left_q <= '0;
            parse_output_q <= 1'b0;
            if (!parse_chain) begin
              parse_emitted_q <= 1'b0;
            end
          end
        end
        P_ACTIVE, P_STOPPED: begin
          if (row_in) begin
            parsed_q <= parsed_q + 1'b1;
          end
          if (row_in && parser_q == P_ACTIVE) begin
            parse_first_q <= 1'b0;
            if (parse_rows_left_q != '0) begin
              parse_rows_left_q <= parse_rows_left_q - 1'b1;
            end else if (parse_emit || parse_skip) begin
              parse_rows_left_q <= frame_rows(parsed_head.count, parsed_head.area_len) - 1'b1;
              parse_output_q <= parse_emit;
              if (parse_emit) begin
                parse_emitted_q <= 1'b1;
              end
            end
          end
          if (parse_stop) begin
            parser_q <= P_STOPPED;
          end
          if (parse_finish) begin
            parser_q <= P_IDLE;
          end
        end
        default: parser_q <= P_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start_pop) begin
      parse_feed_q   <= start_out[START_W-1-:FEED_W];
      parse_list_q   <= jfh_list_e'(start_out[STREAM_ID_W+2]);
      parse_silent_q <= start_out[STREAM_ID_W+1];
      parse_chain_q  <= parse_chain;
      if (!parse_chain) begin
        parse_point_q <= feed_drain_point[start_out[START_W-1-:FEED_W]];
        parse_epoch_q <= feed_drain_epoch[start_out[START_W-1-:FEED_W]];
      end
    end
    if (row_in && parser_q == P_ACTIVE) begin
      parse_page_q <= tag_pos.page;
    end
    if (parse_emit && seq_before(parse_point_q, parsed_end)) begin
      parse_point_q <= parsed_end;
    end
  end

  // rows of emitted frames go to the emitter
  assign row_push = row_in && (parser_q == P_ACTIVE) &&
      ((parse_rows_left_q != '0) ? parse_output_q : parse_emit);

  // page releases, issuer before a stream's first row and parser between rows
  assign release_push[0] = cross_now && (issued_q == '0);
  assign release_in[0] = {cursor_q.page, feed_q, !act_q.silent};
  assign release_push[1] = row_in && (parser_q == P_ACTIVE) && !parse_first_q &&
      (tag_pos.page != parse_page_q);
  assign release_in[1] = {parse_page_q, parse_feed_q, !parse_silent_q};

  for (genvar k = 0; k < 2; k++) begin : g_release
    jfh_fifo #(
        .WIDTH(RELQ_W),
        .DEPTH(RELQ_DEPTH)
    ) u_release (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(release_push[k]),
        .in_ready(release_ready[k]),
        .in_data(release_in[k]),
        .out_valid(drain_release_valid[k]),
        .out_ready(release_drain_ready[k]),
        .out_data(release_out[k]),
        .count(release_count[k])
    );

    assign drain_release_page[k] = release_out[k][RELQ_W-1-:PAGE_W];
    assign drain_rsv_release_valid[k] = release_push[k] && release_in[k][0];
    assign drain_rsv_release_feed[k] = release_in[k][1+:FEED_W];
  end

  // the issue limit keeps room in the parser release queue
  assign unused_release = ^{release_ready[1], release_count[1][0], release_count[0]};

  // events to the feed and list state
  always_comb begin
    drain_feed_busy = '0;
    if (issuer_q != I_SELECT) begin
      drain_feed_busy[feed_q] = 1'b1;
    end
    if (parser_q != P_IDLE) begin
      drain_feed_busy[parse_feed_q] = 1'b1;
    end
    if (!walk_drain_idle) begin
      drain_feed_busy[walk_drain_feed] = 1'b1;
    end
    for (int e = 0; e < 2; e++) begin
      if (start_entry_valid_q[e]) begin
        drain_feed_busy[start_entry_q[e][START_W-1-:FEED_W]] = 1'b1;
      end
    end
    for (int t = 0; t < DR_TOKENS; t++) begin
      if (token_entry_valid_q[t] &&
          !((TOKEN_PTR_W'(t) == token_head_q) && (emitter_q == E_WORDS))) begin
        drain_feed_busy[token_entry_q[t].feed] = 1'b1;
      end
    end
  end

  always_comb begin
    drain_feed_loss_issued = 1'b0;
    drain_feed_loss_issued_feed = feed_q;
    drain_feed_mode_done = 1'b0;
    drain_feed_mode_ses = 1'b0;
    drain_feed_mode_feed = feed_q;
    if (!parse_emit && issuer_q == I_ACT && !issuer_blocked) begin
      case (act_q.kind)
        ACT_GAP: begin
          drain_feed_loss_issued = act_q.loss;
        end
        ACT_SES: begin
          drain_feed_mode_done = 1'b1;
          drain_feed_mode_ses  = 1'b1;
        end
        ACT_DONE: begin
          drain_feed_mode_done = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // the head moves where a stream stops, or to its end, and follows the
  // stream into each new page so it never names a returned page
  always_comb begin
    drain_list_update_valid = 1'b0;
    drain_list_update_feed  = parse_feed_q;
    drain_list_update_list  = parse_list_q;
    drain_list_update_pos   = tag_pos;
    drain_list_update_known = 1'b1;
    drain_list_update_cache = parsed_head;
    if (parse_stop) begin
      drain_list_update_valid = 1'b1;
    end else if (parse_finish && parser_q == P_ACTIVE) begin
      drain_list_update_valid = 1'b1;
      drain_list_update_known = 1'b0;
      drain_list_update_pos   = end_out[0+:$bits(pos_t)];
    end else if (release_push[1]) begin
      drain_list_update_valid = 1'b1;
      drain_list_update_known = 1'b0;
    end
  end

  // segment tokens in output order
  always_comb begin
    token_in   = '0;
    token_push = 1'b0;
    if (parse_emit) begin
      token_push = 1'b1;
      token_in.kind = SEG_FRAME;
      token_in.feed = parse_feed_q;
      token_in.seq = parsed_head.seq;
      token_in.count = parsed_head.count;
      token_in.trim = COUNT_W'(parse_point_q - parsed_head.seq);
      token_in.area_len = parsed_head.area_len;
      token_in.set_point = seq_before(parse_point_q, parsed_end);
      token_in.point_epoch = parse_epoch_q;
      token_in.point = parsed_end;
    end else if (issuer_q == I_ACT && !issuer_blocked) begin
      token_in.feed = feed_q;
      token_in.loss = act_q.loss;
      case (act_q.kind)
        ACT_GAP: begin
          token_push = 1'b1;
          token_in.kind = SEG_GAP;
          token_in.seq = feed_drain_point[feed_q];
          token_in.value = WORD_W'(act_q.gap_count);
          token_in.set_point = 1'b1;
          token_in.point_epoch = feed_drain_epoch[feed_q];
          token_in.point = act_q.target;
        end
        ACT_SES: begin
          token_push = 1'b1;
          token_in.kind = SEG_SES;
          token_in.value = WORD_W'(feed_drain_session[feed_q]);
          token_in.set_point = 1'b1;
          token_in.point_epoch = !feed_drain_epoch[feed_q];
          token_in.point = seq_t'(1);
        end
        default: ;
      endcase
    end
  end

  // token queue, open so that feeds with records not yet handed over stay busy
  assign token_ready = !token_entry_valid_q[token_tail_q];
  assign token_valid = token_entry_valid_q[token_head_q];
  assign token_out   = token_entry_q[token_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_entry_valid_q <= '0;
      token_head_q <= '0;
      token_tail_q <= '0;
    end else begin
      if (token_push && token_ready) begin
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
    if (token_push && token_ready) begin
      token_entry_q[token_tail_q] <= token_in;
    end
  end

  // the drain point moves as each record is handed over
  assign drain_feed_dset_valid = hdr_take && token_out.set_point;
  assign drain_feed_dset = '{
          feed: token_out.feed,
          epoch: token_out.point_epoch,
          seq: token_out.point
      };

  jfh_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(DR_PREFETCH_ROWS)
  ) u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(row_push),
      .in_ready(row_ready_unused),
      .in_data(store_drain_data),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data(row_out),
      .count(row_count)
  );

  // skipped frames are reported between handoffs
  assign skip_push = parse_skip ? !parse_silent_q :
      ((issuer_q == I_ACT) && !issuer_blocked && (act_q.kind == ACT_SKIP) && contention_q &&
       !act_q.silent);
  assign skip_in = parse_skip ? parse_feed_q : feed_q;

  jfh_fifo #(
      .WIDTH(FEED_W),
      .DEPTH(4)
  ) u_skip (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(skip_push),
      .in_ready(skip_ready),
      .in_data(skip_in),
      .out_valid(skip_valid),
      .out_ready(skip_pop),
      .out_data(skip_feed),
      .count(skip_count_unused)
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
  assign drain_walk_skip_ready = !emit_drained && !skip_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_valid_q <= 1'b0;
    end else begin
      drained_valid_q <= emit_drained || skip_valid || walk_drain_skip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (emit_drained) begin
      drained_feed_q <= token_out.feed;
    end else if (skip_valid) begin
      drained_feed_q <= skip_feed;
    end else if (walk_drain_skip_valid) begin
      drained_feed_q <= walk_drain_skip_feed;
    end
  end

  // the walker stays off a list that a chained stream or its parser still holds
  always_comb begin
    walk_clash_issuer = chained_q || ((parser_q != P_IDLE) && (parse_feed_q == feed_q) &&
        (parse_list_q != act_q.list));
    walk_clash_parser = parse_chain_q || ((issuer_q != I_SELECT) && (feed_q == parse_feed_q) &&
        (act_q.list != parse_list_q));
    for (int e = 0; e < 2; e++) begin
      if (start_entry_valid_q[e] && (start_entry_q[e][START_W-1-:FEED_W] == feed_q) &&
          (start_entry_q[e][STREAM_ID_W+2] != act_q.list)) begin
        walk_clash_issuer = 1'b1;
      end
      if (start_entry_valid_q[e] && (start_entry_q[e][START_W-1-:FEED_W] == parse_feed_q) &&
          (start_entry_q[e][STREAM_ID_W+2] != parse_list_q)) begin
        walk_clash_parser = 1'b1;
      end
    end
  end

  // covered frames on the other list of the feed in service are skipped by the walker
  always_comb begin
    drain_walk_start = 1'b0;
    drain_walk_feed  = feed_q;
    drain_walk_list  = jfh_list_e'(!act_q.list);
    if (walk_drain_idle) begin
      if ((issuer_q != I_SELECT) && (issuer_q != I_ACT) && !chain_take && !walk_clash_issuer &&
          list_drain_walk_ok[feed_q][!act_q.list]) begin
        drain_walk_start = 1'b1;
      end else if ((parser_q != P_IDLE) && !chain_take && !walk_clash_parser &&
                   list_drain_walk_ok[parse_feed_q][!parse_list_q]) begin
        drain_walk_start = 1'b1;
        drain_walk_feed  = parse_feed_q;
        drain_walk_list  = jfh_list_e'(!parse_list_q);
      end
    end
  end

  assign gb_arb_drained_valid = drained_valid_q;
  assign gb_arb_drained_feed  = drained_feed_q;

endmodule
