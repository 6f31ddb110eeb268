package jfh_gapbuf_pkg;
  import jfh_pkg::*;

  // store geometry
  localparam int ROWS_TOTAL = NPAGES * PAGE_ROWS;
  localparam int ROW_ADDR_W = $clog2(ROWS_TOTAL);
  localparam int ROW_IDX_W = (PAGE_ROWS > 1) ? $clog2(PAGE_ROWS) : 1;
  localparam int POS_ROW_W = ROW_IDX_W + 1;
  localparam int BANK_W = (NBANKS > 1) ? $clog2(NBANKS) : 1;
  localparam int BANK_DEPTH = ROWS_TOTAL / NBANKS;
  localparam int BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int FRAME_ROWS_W = $clog2(FRAME_ROWS_MAX + 1);
  localparam int RSV_MAX = (1 << RSV_W) - 1;


  // write staging and drain queue depths, sized in the unit reference
  localparam int WR_STAGE_ROWS = 4;
  localparam int DR_LIST_ROWS = 8;
  localparam int DR_OUT_ROWS = 4;
  localparam int DR_TOKENS = 8;
  localparam int DR_TOKEN_PTR_W = $clog2(DR_TOKENS);
  localparam int DR_SHARE_ROWS = 2 * PAGE_ROWS;

  // drain streams and their read tags
  localparam int STREAM_ID_W = 2;
  localparam int STREAMS = 1 << STREAM_ID_W;
  localparam int STREAM_ROWS_W = 16;
  localparam int DR_TAG_W = STREAM_ID_W + 1 + PAGE_W + ROW_IDX_W;

  typedef logic [STREAM_ROWS_W-1:0] dr_rows_t;
  typedef logic [STREAM_ID_W-1:0] dr_id_t;

  // the first area byte of a frame lies at byte 22 of its header row, and the
  // drain channel carries the first area word and byte it sends in the
  // header's value field
  localparam int AREA_ROW_OFFSET = 22;
  localparam int START_BYTE_LSB = 16;

  // a row position in a list chain, row PAGE_ROWS meaning the end of the page
  typedef struct packed {
    logic [PAGE_W-1:0] page;
    logic [POS_ROW_W-1:0] row;
  } pos_t;

  // cached header of a list head
  typedef struct packed {
    seq_t seq;
    logic [COUNT_W-1:0] count;
    logic [AREA_LEN_W-1:0] area_len;
    logic epoch;
  } head_t;

  // committed list state
  typedef struct packed {
    logic  has_page;
    pos_t  head;
    pos_t  tail;
    logic  known;
    head_t cache;
  } list_t;

  // drain actions, precomputed per feed
  typedef enum logic [2:0] {
    ACT_NONE = 3'd0,
    ACT_RUN  = 3'd1,
    ACT_GAP  = 3'd2,
    ACT_SES  = 3'd3,
    ACT_DONE = 3'd4
  } act_kind_e;

  typedef struct packed {
    act_kind_e kind;
    logic silent;
    logic loss;
    seq_t first;
    seq_t target;
  } act_t;

  // stream handed from the issuer to the merger
  typedef struct packed {
    feed_t  feed;
    dr_id_t id;
    act_t   act;
  } dr_stream_t;

  // header fields of a stored frame's first row
  function automatic head_t row_head(input logic [ROW_W-1:0] row);
    return
    '{
        seq: seq_t'(row[0+:WORD_W]),
        count: row[2*WORD_W+:COUNT_W],
        area_len: row[2*WORD_W+16+:AREA_LEN_W],
        epoch: row[2*WORD_W+32]
    }
    ;
  endfunction

  // tokens from the drain merger to its emitter
  typedef struct packed {
    jfh_seg_kind_e kind;
    feed_t feed;
    seq_t seq;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] trim;
    logic [AREA_LEN_W-1:0] area_len;
    logic [WORD_W-1:0] value;
    logic loss;
    logic set_point;
    logic point_epoch;
    seq_t point;
    logic [TS_W-1:0] timestamp;
    logic end_of_session;
    logic walked;
    logic [AREA_LEN_W:0] start_word;
    logic [2:0] start_byte;
  } token_t;

  // area words of a stored frame
  function automatic logic [AREA_LEN_W:0] area_words(input logic [AREA_LEN_W-1:0] area_len);
    return (AREA_LEN_W + 1)'((32'(area_len) + 6 + 7) >> 3);
  endfunction

  // rows of a stored frame, a marker being a header alone
  function automatic logic [FRAME_ROWS_W-1:0] frame_rows(input logic [COUNT_W-1:0] count,
                                                         input logic [AREA_LEN_W-1:0] area_len);
    if (count == '0) begin
      return FRAME_ROWS_W'(1);
    end
    return FRAME_ROWS_W'((32'(area_words(area_len)) + 2 + 3) >> 2);
  endfunction

  function automatic logic [ROW_ADDR_W-1:0] row_addr(input pos_t pos);
    return {pos.page, pos.row[ROW_IDX_W-1:0]};
  endfunction

endpackage
