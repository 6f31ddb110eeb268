module jfh_gapbuf_write
  import jfh_pkg::*;
  import jfh_gapbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        arb_gb_wr_hdr_valid,
    input  jfh_wr_hdr_t arb_gb_wr_hdr,
    output logic        gb_arb_wr_hdr_ready,
    input  logic        arb_gb_wr_word_valid,
    input  jfh_word_t   arb_gb_wr_word,
    output logic        gb_arb_wr_word_ready,
    output logic        gb_arb_retire_valid,
    output jfh_retire_t gb_arb_retire,

    input  list_t     list_write_state,
    output logic      write_list_claim,
    output logic      write_list_active,
    output feed_t     write_list_feed,
    output jfh_list_e write_list_list,
    output logic      write_list_held,
    output logic      write_list_commit,
    output feed_t     write_list_commit_feed,
    output jfh_list_e write_list_commit_list,
    output pos_t      write_list_start,
    output pos_t      write_list_end,
    output head_t     write_list_head,

    output logic              write_free_alloc,
    input  logic              free_write_grant,
    input  logic [PAGE_W-1:0] free_write_page,

    output logic              write_link_valid,
    output logic [PAGE_W-1:0] write_link_page,
    output logic [PAGE_W-1:0] write_link_next,
    input  logic              link_write_grant,

    output logic                  write_store_valid,
    output logic [ROW_ADDR_W-1:0] write_store_row,
    output logic [     ROW_W-1:0] write_store_data,
    input  logic                  store_write_grant,

    output logic              write_release_valid,
    output logic [PAGE_W-1:0] write_release_page,
    input  logic              release_write_ready,

    output logic              write_rsv_return_valid,
    output feed_t             write_rsv_return_feed,
    output logic  [RSV_W-1:0] write_rsv_return_pages
);

  localparam int LOG_DEPTH = RSV_MAX + 1;
  localparam int STAGE_COUNT_W = $clog2(WR_STAGE_ROWS + 1);

  typedef enum logic [2:0] {
    W_IDLE,
    W_START,
    W_RUN,
    W_FLUSH,
    W_HANDOFF,
    W_RELEASE
  } state_e;

  // frame being received
  state_e state_q;
  // the aborted flag is read only as the header is taken
  /* verilator lint_off UNUSEDSIGNAL */
  jfh_wr_hdr_t hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic has_page_q;
  logic [PAGE_W-1:0] tail_page_q;
  pos_t start_q;
  pos_t cursor_q;
  logic [RSV_W-1:0] pages_left_q;
  logic [RSV_W-1:0] used_q;
  logic spare_valid_q;
  logic [PAGE_W-1:0] spare_q;
  logic [LOG_DEPTH-1:0][PAGE_W-1:0] log_q;
  logic [RSV_W-1:0] log_count_q;
  logic [RSV_W-1:0] release_index_q;
  logic good_q;
  logic words_done_q;
  logic eos_q;
  logic in_row0_q;
  logic [1:0] slot_q;
  logic [15:0] area0_q;
  logic [WORD_W-1:0] row0_word3_q;
  logic [ROW_WORDS-1:0][WORD_W-1:0] accum_q;

  // frame waiting for its header row and commit
  logic back_valid_q;
  logic back_commit_q;
  feed_t back_feed_q;
  jfh_list_e back_list_q;
  head_t back_head_q;
  pos_t back_start_q;
  pos_t back_end_q;
  logic [ROW_W-1:0] back_row_q;
  logic [RSV_W-1:0] back_return_q;

  logic retire_valid_q;
  jfh_retire_t retire_q;

  logic hdr_take;
  list_t tail_info;
  logic unused_tail_info;
  logic word_take;
  logic word_last;
  logic word_good;
  logic stage_push;
  logic [ROW_W-1:0] stage_push_row;
  logic stage_ready;
  logic stage_valid;
  logic stage_pop;
  logic [ROW_W-1:0] stage_row;
  logic [STAGE_COUNT_W-1:0] stage_count;
  logic start_need_page;
  logic cross_need_page;
  logic take_spare;
  logic [ROW_W-1:0] header_row;
  logic rows_done;
  logic back_free;
  logic handoff;
  logic back_write;
  logic release_done;

  assign back_free = !back_valid_q || back_commit_q;

  // header accept
  assign gb_arb_wr_hdr_ready = (state_q == W_IDLE);
  assign hdr_take = arb_gb_wr_hdr_valid && gb_arb_wr_hdr_ready;
  assign write_list_claim = hdr_take;
  assign write_list_active = (state_q != W_IDLE);
  assign write_list_feed = hdr_take ? arb_gb_wr_hdr.feed : hdr_q.feed;
  assign write_list_list = hdr_take ? arb_gb_wr_hdr.list : hdr_q.list;

  // a frame of the same list still waiting for its commit sets the tail
  always_comb begin
    tail_info = list_write_state;
    if (back_valid_q && (arb_gb_wr_hdr.feed == back_feed_q) &&
        (arb_gb_wr_hdr.list == back_list_q)) begin
      tail_info.has_page = 1'b1;
      tail_info.tail = back_end_q;
    end
  end

  assign unused_tail_info = ^{tail_info.head, tail_info.known, tail_info.cache};

  // word accept
  assign gb_arb_wr_word_ready = ((state_q == W_RUN) || (state_q == W_START)) &&
      !words_done_q && stage_ready;
  assign word_take = arb_gb_wr_word_valid && gb_arb_wr_word_ready;
  assign word_last = word_take && arb_gb_wr_word.last;
  assign word_good = !arb_gb_wr_word.status.fcs_error && !arb_gb_wr_word.status.framing_error;

  always_comb begin
    stage_push = 1'b0;
    stage_push_row = accum_q;
    if (word_take && !in_row0_q && ((slot_q == 2'd3) || arb_gb_wr_word.last)) begin
      stage_push = 1'b1;
      stage_push_row[slot_q*WORD_W+:WORD_W] = arb_gb_wr_word.data;
    end
  end

  jfh_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(WR_STAGE_ROWS)
  ) u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(stage_push),
      .in_ready(stage_ready),
      .in_data(stage_push_row),
      .out_valid(stage_valid),
      .out_ready(stage_pop),
      .out_data(stage_row),
      .count(stage_count)
  );

  assign rows_done = (stage_count == '0);

  // page for the first row, or for a row past the end of a page
  assign start_need_page = (state_q == W_START);
  assign cross_need_page = ((state_q == W_RUN) || (state_q == W_FLUSH)) && stage_valid &&
      good_q && (cursor_q.row == POS_ROW_W'(PAGE_ROWS));
  assign write_free_alloc = !spare_valid_q && (pages_left_q != '0) &&
      (start_need_page || cross_need_page);

  always_comb begin
    write_link_valid = 1'b0;
    write_link_page = cursor_q.page;
    write_link_next = spare_q;
    take_spare = 1'b0;
    if (start_need_page && spare_valid_q) begin
      write_link_valid = has_page_q;
      write_link_page = tail_page_q;
      take_spare = !has_page_q || link_write_grant;
    end else if (cross_need_page && spare_valid_q) begin
      write_link_valid = 1'b1;
      take_spare = link_write_grant;
    end
  end

  // row writes, the header row of the waiting frame first
  assign back_write = back_valid_q && !back_commit_q;

  always_comb begin
    write_store_valid = 1'b0;
    write_store_row = row_addr(cursor_q);
    write_store_data = stage_row;
    stage_pop = 1'b0;
    if (back_write) begin
      write_store_valid = 1'b1;
      write_store_row   = row_addr(back_start_q);
      write_store_data  = back_row_q;
    end else if ((state_q == W_RUN || state_q == W_FLUSH) && stage_valid) begin
      if (!good_q) begin
        stage_pop = 1'b1;
      end else if (cursor_q.row != POS_ROW_W'(PAGE_ROWS)) begin
        write_store_valid = 1'b1;
        stage_pop = store_write_grant;
      end
    end
    if (state_q == W_RELEASE && stage_valid) begin
      stage_pop = 1'b1;
    end
  end

  always_comb begin
    logic [WORD_W-1:0] word2;
    logic [WORD_W-1:0] word3;
    logic [15:0] area0;
    logic eos;
    area0 = area0_q;
    word3 = row0_word3_q;
    eos   = eos_q;
    if (word_last) begin
      eos = arb_gb_wr_word.status.end_of_session;
      if (in_row0_q && slot_q == 2'd2) begin
        area0 = arb_gb_wr_word.data[63:48];
      end else if (in_row0_q) begin
        word3 = arb_gb_wr_word.data;
      end
    end
    word2 = '0;
    word2[15:0] = 16'(hdr_q.count);
    word2[31:16] = 16'(hdr_q.area_len);
    word2[32] = hdr_q.epoch;
    word2[33] = eos;
    word2[63:48] = area0;
    header_row = {word3, word2, hdr_q.timestamp, WORD_W'(hdr_q.seq)};
  end

  // a good frame moves to the commit slot once its other rows are written
  assign handoff = back_free && !spare_valid_q && (
      ((state_q == W_RUN) && word_last && word_good && !stage_push && rows_done) ||
      ((state_q == W_FLUSH) && good_q && rows_done));

  // frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= W_IDLE;
      pages_left_q <= '0;
      used_q <= '0;
      spare_valid_q <= 1'b0;
      log_count_q <= '0;
      release_index_q <= '0;
      good_q <= 1'b1;
      words_done_q <= 1'b0;
      in_row0_q <= 1'b1;
      slot_q <= 2'd2;
    end else begin
      if (free_write_grant) begin
        spare_valid_q <= 1'b1;
        pages_left_q  <= pages_left_q - 1'b1;
      end

      if (take_spare) begin
        spare_valid_q <= 1'b0;
        used_q <= used_q + 1'b1;
        log_count_q <= log_count_q + 1'b1;
      end

      if (word_take) begin
        if (in_row0_q && slot_q == 2'd3) begin
          in_row0_q <= 1'b0;
        end
        slot_q <= slot_q + 2'd1;
        if (word_last) begin
          good_q <= word_good;
          words_done_q <= 1'b1;
        end
      end

      case (state_q)
        W_IDLE:  ;
        W_START: begin
          if (take_spare) begin
            state_q <= (words_done_q || word_last) ? W_FLUSH : W_RUN;
          end
        end
        W_RUN: begin
          if (handoff) begin
            state_q <= W_IDLE;
          end else if (word_last) begin
            state_q <= W_FLUSH;
          end
        end
        W_FLUSH: begin
          if (handoff) begin
            state_q <= W_IDLE;
          end else if (!good_q && rows_done) begin
            release_index_q <= '0;
            state_q <= W_RELEASE;
          end else if (good_q && rows_done) begin
            state_q <= W_HANDOFF;
          end
        end
        W_HANDOFF: begin
          if (spare_valid_q) begin
            if (release_write_ready) begin
              spare_valid_q <= 1'b0;
            end
          end else if (back_free) begin
            state_q <= W_IDLE;
          end
        end
        W_RELEASE: begin
          if (release_index_q != log_count_q) begin
            if (release_write_ready) begin
              release_index_q <= release_index_q + 1'b1;
            end
          end else if (spare_valid_q) begin
            if (release_write_ready) begin
              spare_valid_q <= 1'b0;
            end
          end else if (release_done) begin
            state_q <= W_IDLE;
          end
        end
        default: state_q <= W_IDLE;
      endcase

      if (hdr_take) begin
        pages_left_q <= arb_gb_wr_hdr.pages;
        used_q <= '0;
        log_count_q <= '0;
        good_q <= !arb_gb_wr_hdr.aborted;
        words_done_q <= (arb_gb_wr_hdr.count == '0);
        in_row0_q <= 1'b1;
        slot_q <= 2'd2;
        // the marker of a heartbeat that ended bad takes no page and only returns its reservation
        if (arb_gb_wr_hdr.aborted) begin
          release_index_q <= '0;
          state_q <= W_RELEASE;
        end else if (!tail_info.has_page || (tail_info.tail.row == POS_ROW_W'(PAGE_ROWS))) begin
          state_q <= W_START;
        end else begin
          state_q <= (arb_gb_wr_hdr.count == '0) ? W_FLUSH : W_RUN;
        end
      end
    end
  end

  // a bad frame retires after the good frame ahead of it has committed
  assign release_done = (state_q == W_RELEASE) && (release_index_q == log_count_q) &&
      !spare_valid_q && !back_valid_q;

  // frame fields and row assembly
  always_ff @(posedge clk) begin
    if (hdr_take) begin
      hdr_q <= arb_gb_wr_hdr;
      has_page_q <= tail_info.has_page;
      tail_page_q <= tail_info.tail.page;
      start_q <= tail_info.tail;
      cursor_q <= '{page: tail_info.tail.page, row: tail_info.tail.row + 1'b1};
      eos_q <= 1'b0;
      area0_q <= '0;
      row0_word3_q <= '0;
      accum_q <= '0;
    end
    if (free_write_grant) begin
      spare_q <= free_write_page;
    end
    if (take_spare) begin
      log_q[log_count_q] <= spare_q;
      if (start_need_page) begin
        start_q  <= '{page: spare_q, row: '0};
        cursor_q <= '{page: spare_q, row: POS_ROW_W'(1)};
      end else begin
        cursor_q <= '{page: spare_q, row: '0};
      end
    end
    if (stage_pop && good_q && (state_q != W_RELEASE) && !take_spare) begin
      cursor_q.row <= cursor_q.row + 1'b1;
    end
    if (word_take) begin
      if (in_row0_q) begin
        if (slot_q == 2'd2) begin
          area0_q <= arb_gb_wr_word.data[63:48];
        end else begin
          row0_word3_q <= arb_gb_wr_word.data;
        end
      end else if (stage_push) begin
        accum_q <= '0;
      end else begin
        accum_q[slot_q] <= arb_gb_wr_word.data;
      end
      if (word_last) begin
        eos_q <= arb_gb_wr_word.status.end_of_session;
      end
    end
  end

  // commit slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_q   <= 1'b0;
      back_commit_q  <= 1'b0;
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= back_commit_q || release_done;
      if (back_commit_q) begin
        back_valid_q  <= 1'b0;
        back_commit_q <= 1'b0;
      end else if (back_write && store_write_grant) begin
        back_commit_q <= 1'b1;
      end
      if (handoff || (state_q == W_HANDOFF && !spare_valid_q && back_free)) begin
        back_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handoff || (state_q == W_HANDOFF && !spare_valid_q && back_free)) begin
      back_feed_q <= hdr_q.feed;
      back_list_q <= hdr_q.list;
      back_head_q <= '{
          seq: hdr_q.seq,
          count: hdr_q.count,
          area_len: hdr_q.area_len,
          epoch: hdr_q.epoch
      };
      back_start_q <= start_q;
      back_end_q <= cursor_q;
      back_row_q <= header_row;
      back_return_q <= hdr_q.pages - used_q;
    end
    if (back_commit_q) begin
      retire_q <= '{feed: back_feed_q, list: back_list_q, good: 1'b1};
    end else if (release_done) begin
      retire_q <= '{feed: hdr_q.feed, list: hdr_q.list, good: 1'b0};
    end
  end

  // page returns
  assign write_release_valid = ((state_q == W_HANDOFF) && spare_valid_q) ||
      ((state_q == W_RELEASE) && ((release_index_q != log_count_q) || spare_valid_q));
  assign write_release_page = ((state_q == W_RELEASE) && (release_index_q != log_count_q)) ?
      log_q[release_index_q] : spare_q;

  assign gb_arb_retire_valid = retire_valid_q;
  assign gb_arb_retire = retire_q;

  // list commit
  assign write_list_held = back_valid_q;
  assign write_list_commit = back_commit_q;
  assign write_list_commit_feed = back_feed_q;
  assign write_list_commit_list = back_list_q;
  assign write_list_start = back_start_q;
  assign write_list_end = back_end_q;
  assign write_list_head = back_head_q;

  assign write_rsv_return_valid = back_commit_q || release_done;
  assign write_rsv_return_feed = back_commit_q ? back_feed_q : hdr_q.feed;
  assign write_rsv_return_pages = back_commit_q ? back_return_q : hdr_q.pages;

endmodule
