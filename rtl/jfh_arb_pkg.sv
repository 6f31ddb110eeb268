package jfh_arb_pkg;
  import jfh_pkg::*;

  localparam int HDRQ_W = $clog2(HDRQ_DEPTH);
  localparam int LB_ADDR_W = $clog2(LB_WORDS);
  localparam int AREA_WORDS_W = $clog2(AREA_WORDS_MAX + 1);
  localparam int HOLE_PTR_W = (HOLE_DEPTH > 1) ? $clog2(HOLE_DEPTH) : 1;
  localparam int HOLE_COUNT_W = $clog2(HOLE_DEPTH + 1);
  localparam int BACKLOG_W = $clog2(NPAGES * PAGE_ROWS + 2 * NRX * HDRQ_DEPTH + 1);
  // headers more than 2 ** (ARRIVAL_W - 1) - 1 cycles apart are ordered freely
  localparam int ARRIVAL_W = 9;

  typedef logic [ARRIVAL_W-1:0] arrival_t;

  typedef enum logic [1:0] {
    KIND_DROP = 2'd0,
    KIND_CUT  = 2'd1,
    KIND_BUF  = 2'd2
  } jfh_arb_kind_e;

  typedef struct packed {
    seq_t first;
    seq_t last_end;
  } jfh_arb_range_t;

  typedef struct packed {
    logic valid;
    logic [LINE_W-1:0] line;
    jfh_arb_range_t range;
    seq_t saved_fill;
    logic [HOLE_COUNT_W-1:0] popped;
  } jfh_arb_head_lock_t;

  typedef struct packed {
    logic valid;
    logic [LINE_W-1:0] line;
    logic [LANE_W-1:0] lane;
    jfh_arb_range_t range;
    seq_t saved_expected;
    seq_t saved_gap_hi;
    seq_t saved_fill;
    logic saved_overflow;
    logic moved_fill;
    logic pushed;
    logic unlisted;
    logic first_frame;
    logic cut;
    logic session_change;
    logic refused;
    logic fill_list;
    session_t session;
  } jfh_arb_tail_lock_t;

  // feed table entry
  typedef struct packed {
    logic started;
    session_t session;
    logic epoch;
    seq_t expected;
    seq_t fill;
    seq_t gap_hi;
    jfh_arb_range_t [HOLE_DEPTH-1:0] holes;
    logic [HOLE_DEPTH-1:0] hole_lose;
    logic [HOLE_PTR_W-1:0] hole_head;
    logic [HOLE_COUNT_W-1:0] hole_count;
    logic overflow;
    logic unkept;
    jfh_arb_head_lock_t head;
    jfh_arb_tail_lock_t tail;
    logic fill_owned;
    logic [LANE_W-1:0] fill_lane;
    logic [HDRQ_W+LINE_W:0] fill_pending;
    logic [BACKLOG_W-1:0] backlog;
    logic [BACKLOG_W-1:0] aborted;
    logic loss_unsent;
    logic closed;
    logic [1:0] progress_valid;
    seq_t [1:0] progress;
  } jfh_arb_feed_t;

  // decision write from a lane, applied at the end of its third stage
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [LANE_W-1:0] lane;
    logic ended;
    logic good;
    logic adopt;
    session_t session;
    logic session_change;
    logic write_expected;
    seq_t expected;
    logic write_fill;
    logic fill_to_expected;
    seq_t fill;
    logic push_hole;
    jfh_arb_range_t hole;
    logic lose;
    logic lose_head;
    logic [HOLE_COUNT_W-1:0] pop_holes;
    logic take_head;
    logic take_tail;
    logic cut;
    jfh_arb_range_t range;
    logic buffered;
    logic fill_list;
  } jfh_arb_update_t;

  // lock release at a frame's end
  typedef struct packed {
    feed_t feed;
    seq_t  seq;
    logic  good;
  } jfh_arb_end_t;

  // decision classes
  typedef enum logic [3:0] {
    CLASS_NONE,
    CLASS_DROP,
    CLASS_DEFER,
    CLASS_DUP,
    CLASS_ADOPT_BEAT,
    CLASS_SESSION,
    CLASS_BEAT,
    CLASS_IN_ORDER,
    CLASS_FILL,
    CLASS_APPEND
  } jfh_arb_class_e;

  function automatic logic [AREA_WORDS_W-1:0] area_words(input logic [AREA_LEN_W-1:0] area_len);
    logic [AREA_LEN_W+1:0] bytes;
    bytes = {2'b00, area_len} + (AREA_LEN_W + 2)'(6 + 7);
    return AREA_WORDS_W'(bytes >> 3);
  endfunction

  function automatic logic [RSV_W-1:0] frame_pages(input logic [AREA_LEN_W-1:0] area_len);
    logic [AREA_WORDS_W+1:0] words;
    logic [AREA_WORDS_W+1:0] rows;
    words = (AREA_WORDS_W + 2)'(area_words(area_len)) + (AREA_WORDS_W + 2)'(2 + ROW_WORDS - 1);
    rows  = words >> $clog2(ROW_WORDS);
    return RSV_W'((rows + (AREA_WORDS_W + 2)'(PAGE_ROWS - 1)) >> $clog2(PAGE_ROWS));
  endfunction

  function automatic logic arrival_before(input arrival_t a, input arrival_t b);
    arrival_t distance;
    distance = b - a;
    return (distance != '0) && !distance[ARRIVAL_W-1];
  endfunction

  function automatic logic ranges_overlap(input jfh_arb_range_t a, input jfh_arb_range_t b);
    return seq_before(a.first, b.last_end) && seq_before(b.first, a.last_end);
  endfunction

endpackage
