package jfh_pkg;

  // build sizes
`ifdef JFH_PROOF
  localparam int NLINES = 2;
  localparam int NFEEDS = 2;
  localparam int NBANKS = 2;
  localparam int PAGE_ROWS = 2;
  localparam int SEQ_W = 8;
  localparam int SESSION_W = 8;
  localparam int HDRQ_DEPTH = 4;
`ifdef JFH_LAYOUT
  // the layout of jfh_arb and jfh_gapbuf at the proof sizes keeps the line buffers and the store
  // on their macros, which the proof's few pages and words would put in flops
  localparam int NPAGES = 32;
  localparam int LB_WORDS = 128;
`else
  localparam int NPAGES = 8;
  localparam int LB_WORDS = 32;
`endif
`elsif JFH_SMALL
  localparam int NLINES = 4;
  localparam int NFEEDS = 8;
  localparam int NPAGES = 1024;
  localparam int NBANKS = 8;
  localparam int PAGE_ROWS = 8;
  localparam int SEQ_W = 64;
  localparam int SESSION_W = 64;
  localparam int LB_WORDS = 512;
  localparam int HDRQ_DEPTH = 32;
`else
  localparam int NLINES = 16;
  localparam int NFEEDS = 32;
  localparam int NPAGES = 4096;
  localparam int NBANKS = 16;
  localparam int PAGE_ROWS = 8;
  localparam int SEQ_W = 64;
  localparam int SESSION_W = 64;
  localparam int LB_WORDS = 512;
  localparam int HDRQ_DEPTH = 32;
`endif

  // derived sizes
  localparam int NPAIRS = NLINES / 2;
  localparam int NRX = NLINES + 1;
  localparam int REC_LINE = NLINES;
  localparam int NLANES = NPAIRS + 1;
  localparam int REC_LANE = NPAIRS;
  localparam int LINE_W = $clog2(NRX);
  localparam int LANE_W = $clog2(NLANES);
  localparam int FEED_W = (NFEEDS > 1) ? $clog2(NFEEDS) : 1;
  localparam int PAIR_W = (NPAIRS > 1) ? $clog2(NPAIRS) : 1;
  localparam int PAGE_W = $clog2(NPAGES);
  localparam int HOLE_DEPTH = 2;

  // wire format
  localparam int WORD_W = 64;
  localparam int KEEP_W = WORD_W / 8;
  localparam int TS_W = 64;
  localparam int COUNT_W = 16;
  localparam int AREA_LEN_W = 11;
  localparam int MAX_IP_LEN = 1500;
  localparam int MAX_AREA_LEN = MAX_IP_LEN - 20 - 8 - 20;
  localparam int AREA_WORDS_MAX = (MAX_AREA_LEN + 6 + WORD_W / 8 - 1) / (WORD_W / 8);

  // gap-buffer rows and pages
  localparam int ROW_W = 256;
  localparam int ROW_WORDS = ROW_W / WORD_W;
  localparam int PAGE_BYTES = PAGE_ROWS * ROW_W / 8;
  localparam int FRAME_ROWS_MAX = (2 + AREA_WORDS_MAX + ROW_WORDS - 1) / ROW_WORDS;
  localparam int RSV_W = $clog2((FRAME_ROWS_MAX + PAGE_ROWS - 1) / PAGE_ROWS + 2);
  localparam int QUOTA_KIB_W = 10;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [FEED_W-1:0] feed_t;
  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [PAIR_W-1:0] pair_t;

  // serial-number order over SEQ_W bits
  // Only the sign bit of the difference is read, so synthesis keeps the borrow chain alone
  // instead of a full subtractor and a zero test of its result.
  function automatic logic seq_at_or_before(input seq_t a, input seq_t b);
    seq_t diff;
    diff = b - a;
    return !diff[SEQ_W-1];
  endfunction

  function automatic logic seq_before(input seq_t a, input seq_t b);
    return (a != b) && seq_at_or_before(a, b);
  endfunction

  // ingress to arbitration
  typedef struct packed {
    logic fcs_error;
    logic framing_error;
    logic end_of_session;
  } jfh_status_t;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic last;
    jfh_status_t status;
  } jfh_word_t;

  typedef struct packed {
    feed_t feed;
    session_t session;
    seq_t seq;
    logic [COUNT_W-1:0] count;
    logic [AREA_LEN_W-1:0] area_len;
    logic [TS_W-1:0] timestamp;
  } jfh_frame_hdr_t;

  // segments into the output lane
  typedef enum logic [1:0] {
    SEG_FRAME = 2'd0,
    SEG_GAP   = 2'd1,
    SEG_SES   = 2'd2
  } jfh_seg_kind_e;

  typedef struct packed {
    jfh_seg_kind_e kind;
    feed_t feed;
    seq_t seq;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] trim;
    logic [AREA_LEN_W-1:0] area_len;
    logic [TS_W-1:0] timestamp;
    logic [WORD_W-1:0] value;
    logic buffered;
  } jfh_seg_hdr_t;

  // output records
  typedef enum logic [1:0] {
    REC_MSG = 2'd0,
    REC_END = 2'd1,
    REC_GAP = 2'd2,
    REC_SES = 2'd3
  } jfh_rec_kind_e;

  typedef struct packed {
    jfh_rec_kind_e kind;
    feed_t feed;
    seq_t seq;
    logic [COUNT_W-1:0] length;
    logic [TS_W-1:0] timestamp;
    logic good;
    logic fcs_error;
    logic framing_error;
    logic end_of_session;
    logic buffered;
  } jfh_out_user_t;

  // arbitration and gap buffer
  typedef enum logic {
    LIST_FILL = 1'b0,
    LIST_BUF  = 1'b1
  } jfh_list_e;

  typedef struct packed {
    feed_t feed;
    logic [RSV_W-1:0] pages;
  } jfh_rsv_req_t;

  typedef struct packed {
    feed_t feed;
    jfh_list_e list;
    logic epoch;
    seq_t seq;
    logic [COUNT_W-1:0] count;
    logic [AREA_LEN_W-1:0] area_len;
    logic [TS_W-1:0] timestamp;
    logic [RSV_W-1:0] pages;
    logic aborted;
  } jfh_wr_hdr_t;

  typedef struct packed {
    feed_t feed;
    jfh_list_e list;
    logic good;
  } jfh_retire_t;

  typedef struct packed {
    feed_t feed;
    logic  epoch;
    seq_t  seq;
  } jfh_dset_t;

  typedef enum logic [1:0] {
    CLOSE_LOSS    = 2'd0,
    CLOSE_EPOCH   = 2'd1,
    CLOSE_DISABLE = 2'd2
  } jfh_close_kind_e;

  // An epoch or disable close carries the first two kept holes as loss ranges. joined marks an
  // epoch close whose old appends have all joined their list, because no new-epoch append will.
  typedef struct packed {
    jfh_close_kind_e kind;
    feed_t feed;
    logic epoch;
    seq_t first;
    seq_t last_end;
    seq_t next_first;
    seq_t next_last_end;
    logic joined;
    session_t session;
  } jfh_close_t;

  typedef struct packed {
    feed_t feed;
    logic  epoch;
    seq_t  first;
    seq_t  last_end;
  } jfh_hole_t;

  // loss declaration, tagged with the head gap it was made for
  typedef struct packed {
    feed_t feed;
    logic  epoch;
    seq_t  first;
  } jfh_loss_t;

  // committed feed state, as seen by the other units
  typedef struct packed {
    logic enabled;
    logic busy;
    logic started;
    logic epoch;
    session_t session;
    seq_t expected;
    seq_t frontier;
    logic hole_valid;
    seq_t hole_end;
    logic hole_lose;
    seq_t gap_hi;
    logic hole_overflow;
    logic head_locked;
    logic tail_locked;
    logic [1:0] progress_valid;
    seq_t [1:0] progress;
  } jfh_feed_view_t;

  // hole life cycle events, per feed and cycle
  // a close drops the kept holes, and a loss and a GAP of a hole past them can meet it
  localparam int HOLE_CNT_W = $clog2(HOLE_DEPTH + 3);

  typedef struct packed {
    logic opened;
    logic filled;
    logic [HOLE_CNT_W-1:0] dropped;
  } jfh_hole_evt_t;

  // drain progress over the buffered list of a feed, per pair and cycle
  typedef enum logic [1:0] {
    PASS_ENTRY = 2'd0,
    PASS_GAP   = 2'd1,
    PASS_SES   = 2'd2
  } jfh_pass_kind_e;

  typedef struct packed {
    feed_t feed;
    logic epoch;
    jfh_pass_kind_e kind;
    logic loss;
    seq_t first;
    seq_t last_end;
  } jfh_pass_t;

  // recovery requests
  typedef struct packed {
    feed_t feed;
    session_t session;
    seq_t first;
    logic [COUNT_W-1:0] count;
  } jfh_req_t;

  // counter events
  typedef struct packed {
    logic frame;
    logic fcs_abort;
    logic malformed;
  } jfh_rx_evt_t;

  typedef struct packed {
    logic duplicate;
    logic overflow;
    logic [COUNT_W-1:0] trimmed;
  } jfh_arb_evt_t;

  typedef struct packed {
    logic gap;
    logic request;
    logic recovered;
    logic lost;
  } jfh_rec_evt_t;

  // configuration
  localparam int HOLD_NS_W = 14;
  localparam int TIMEOUT_NS_W = 32;
  localparam int TIMER_W = TIMEOUT_NS_W - 1;

  // nanoseconds to cycles at 25/64 cycles per ns, rounded up, so no timer runs short
  function automatic logic [TIMER_W-1:0] ns_cycles(input logic [TIMEOUT_NS_W-1:0] ns);
    logic [TIMEOUT_NS_W+5:0] scaled;
    scaled = ((TIMEOUT_NS_W + 6)'(ns) << 4) + ((TIMEOUT_NS_W + 6)'(ns) << 3) +
        (TIMEOUT_NS_W + 6)'(ns) + (TIMEOUT_NS_W + 6)'(63);
    return TIMER_W'(scaled >> 6);
  endfunction

  // hold_cycles and recov_timeout_cycles follow their nanosecond fields one cycle after a write
  typedef struct packed {
    logic enable;
    logic [31:0] group;
    logic [15:0] port;
    pair_t pair;
    logic [QUOTA_KIB_W-1:0] quota_kib;
    logic [HOLD_NS_W-1:0] hold_ns;
    logic [HOLD_NS_W-2:0] hold_cycles;
    logic [3:0] retries;
  } jfh_feed_cfg_t;

  typedef struct packed {
    logic [47:0] local_mac;
    logic [31:0] local_ip;
    logic [47:0] server_mac;
    logic [31:0] server_ip;
    logic [15:0] server_port;
    logic [15:0] recov_port_base;
    logic req_vlan_enable;
    logic [15:0] req_vlan_tci;
    logic [TIMEOUT_NS_W-1:0] recov_timeout_ns;
    logic [TIMER_W-1:0] recov_timeout_cycles;
    logic [15:0] req_interval;
    logic [7:0] req_burst;
    logic [PAGE_W:0] floor_pages;
  } jfh_global_cfg_t;

endpackage
