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
    output logic      write_list_commit,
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
    W_HEADER,
    W_COMMIT,
    W_SPARE,
    W_RELEASE
  } state_e;

  state_e state_q;
  jfh_wr_hdr_t hdr_q;
  logic has_page_q;
  pos_t tail_q;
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
  logic [WORD_W-1:0] area0_q;
  logic [WORD_W-1:0] row0_word3_q;
  logic [ROW_WORDS-1:0][WORD_W-1:0] accum_q;
  logic retire_valid_q;
  jfh_retire_t retire_q;

  logic hdr_take;
  logic word_take;
  logic word_last;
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

  // header accept
  assign gb_arb_wr_hdr_ready = (state_q == W_IDLE);
  assign hdr_take = arb_gb_wr_hdr_valid && gb_arb_wr_hdr_ready;
  assign write_list_claim = hdr_take;
  assign write_list_active = (state_q != W_IDLE);
  assign write_list_feed = hdr_take ? arb_gb_wr_hdr.feed : hdr_q.feed;
  assign write_list_list = hdr_take ? arb_gb_wr_hdr.list : hdr_q.list;

  // word accept
  assign gb_arb_wr_word_ready = (state_q == W_RUN || state_q == W_START) &&
      (hdr_q.count != '0) && !words_done_q && stage_ready;
  assign word_take = arb_gb_wr_word_valid && gb_arb_wr_word_ready;
  assign word_last = word_take && arb_gb_wr_word.last;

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

  // page for the first row, or for a row past the end of a page
  assign start_need_page = (state_q == W_START);
  assign cross_need_page = (state_q != W_START) && (state_q != W_IDLE) && stage_valid &&
      good_q && (cursor_q.row == POS_ROW_W'(PAGE_ROWS));
  assign write_free_alloc = !spare_valid_q && (pages_left_q != '0) && (start_need_page ||
      (((state_q == W_RUN) || (state_q == W_FLUSH)) && (cursor_q.row == POS_ROW_W'(PAGE_ROWS))));

  always_comb begin
    write_link_valid = 1'b0;
    write_link_page = cursor_q.page;
    write_link_next = spare_q;
    take_spare = 1'b0;
    if (start_need_page && spare_valid_q) begin
      write_link_valid = has_page_q;
      write_link_page = tail_q.page;
      take_spare = !has_page_q || link_write_grant;
    end else if (cross_need_page && spare_valid_q) begin
      write_link_valid = 1'b1;
      take_spare = link_write_grant;
    end
  end

  // row writes, header row last
  always_comb begin
    write_store_valid = 1'b0;
    write_store_row = row_addr(cursor_q);
    write_store_data = stage_row;
    stage_pop = 1'b0;
    if (state_q != W_START && state_q != W_IDLE && stage_valid) begin
      if (!good_q) begin
        stage_pop = 1'b1;
      end else if (cursor_q.row != POS_ROW_W'(PAGE_ROWS)) begin
        write_store_valid = 1'b1;
        stage_pop = store_write_grant;
      end
    end
    if (state_q == W_HEADER) begin
      write_store_valid = 1'b1;
      write_store_row   = row_addr(start_q);
      write_store_data  = header_row;
    end
  end

  always_comb begin
    logic [WORD_W-1:0] word2;
    word2 = '0;
    word2[15:0] = 16'(hdr_q.count);
    word2[31:16] = 16'(hdr_q.area_len);
    word2[32] = hdr_q.epoch;
    word2[33] = eos_q;
    word2[63:48] = area0_q[63:48];
    header_row = {row0_word3_q, word2, hdr_q.timestamp, WORD_W'(hdr_q.seq)};
  end

  assign rows_done = !stage_valid && (stage_count == '0);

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
      retire_valid_q <= 1'b0;
    end else begin
      retire_valid_q <= 1'b0;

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
        if (in_row0_q) begin
          if (slot_q == 2'd3) begin
            in_row0_q <= 1'b0;
          end
          slot_q <= slot_q + 2'd1;
        end else begin
          slot_q <= slot_q + 2'd1;
        end
        if (word_last) begin
          good_q <= !arb_gb_wr_word.status.fcs_error && !arb_gb_wr_word.status.framing_error;
          words_done_q <= 1'b1;
        end
      end

      case (state_q)
        W_IDLE: begin
          if (hdr_take) begin
            pages_left_q <= arb_gb_wr_hdr.pages;
            used_q <= '0;
            log_count_q <= '0;
            good_q <= 1'b1;
            words_done_q <= (arb_gb_wr_hdr.count == '0);
            in_row0_q <= 1'b1;
            slot_q <= 2'd2;
            if (!list_write_state.has_page ||
                (list_write_state.tail.row == POS_ROW_W'(PAGE_ROWS))) begin
              state_q <= W_START;
            end else if (arb_gb_wr_hdr.count == '0) begin
              state_q <= W_FLUSH;
            end else begin
              state_q <= W_RUN;
            end
          end
        end
        W_START: begin
          if (take_spare) begin
            state_q <= (words_done_q || word_last) ? W_FLUSH : W_RUN;
          end
        end
        W_RUN: begin
          if (word_last) begin
            state_q <= W_FLUSH;
          end
        end
        W_FLUSH: begin
          if (rows_done) begin
            if (good_q) begin
              state_q <= W_HEADER;
            end else begin
              release_index_q <= '0;
              state_q <= W_RELEASE;
            end
          end
        end
        W_HEADER: begin
          if (store_write_grant) begin
            state_q <= W_COMMIT;
          end
        end
        W_COMMIT: begin
          retire_valid_q <= 1'b1;
          state_q <= spare_valid_q ? W_SPARE : W_IDLE;
        end
        W_SPARE: begin
          if (release_write_ready) begin
            spare_valid_q <= 1'b0;
            state_q <= W_IDLE;
          end
        end
        W_RELEASE: begin
          if (release_index_q == log_count_q) begin
            if (!spare_valid_q) begin
              retire_valid_q <= 1'b1;
              state_q <= W_IDLE;
            end else if (release_write_ready) begin
              spare_valid_q <= 1'b0;
            end
          end else if (release_write_ready) begin
            release_index_q <= release_index_q + 1'b1;
          end
        end
        default: state_q <= W_IDLE;
      endcase
    end
  end

  // frame fields and row assembly
  always_ff @(posedge clk) begin
    if (hdr_take) begin
      hdr_q <= arb_gb_wr_hdr;
      has_page_q <= list_write_state.has_page;
      tail_q <= list_write_state.tail;
      start_q <= list_write_state.tail;
      cursor_q <= '{page: list_write_state.tail.page, row: list_write_state.tail.row + 1'b1};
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
    if (stage_pop && good_q && !take_spare) begin
      cursor_q.row <= cursor_q.row + 1'b1;
    end
    if (word_take) begin
      if (in_row0_q) begin
        if (slot_q == 2'd2) begin
          area0_q <= arb_gb_wr_word.data;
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

  // page returns
  assign write_release_valid = (state_q == W_SPARE) ||
      ((state_q == W_RELEASE) && ((release_index_q != log_count_q) || spare_valid_q));
  assign write_release_page = ((state_q == W_RELEASE) && (release_index_q != log_count_q)) ?
      log_q[release_index_q] : spare_q;

  // retire and list commit
  always_ff @(posedge clk) begin
    if (state_q == W_COMMIT || state_q == W_RELEASE) begin
      retire_q <= '{feed: hdr_q.feed, list: hdr_q.list, good: (state_q == W_COMMIT)};
    end
  end

  assign gb_arb_retire_valid = retire_valid_q;
  assign gb_arb_retire = retire_q;

  assign write_list_commit = (state_q == W_COMMIT);
  assign write_list_start = start_q;
  assign write_list_end = cursor_q;
  assign write_list_head = '{
          seq: hdr_q.seq,
          count: hdr_q.count,
          area_len: hdr_q.area_len,
          epoch: hdr_q.epoch
      };

  assign write_rsv_return_valid = write_list_commit ||
      ((state_q == W_RELEASE) && (release_index_q == log_count_q) && !spare_valid_q);
  assign write_rsv_return_feed = hdr_q.feed;
  assign write_rsv_return_pages = write_list_commit ? hdr_q.pages - used_q : hdr_q.pages;

endmodule
